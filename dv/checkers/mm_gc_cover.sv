// Cover points of garbage collection.
module mm_gc_cover
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_t             cfg,
    input logic [MM_SB_W:0] blk_gc_free_count,
    input logic             blk_gc_victim_valid,
    input gc_victim_t       blk_gc_victim,
    input logic             blk_gc_zero_valid,
    input logic             blk_gc_release_valid,
    input logic             gc_blk_release_ready,
    input logic             gc_sched_read_valid,
    input logic             gc_sched_read_ready,
    input flash_read_t      gc_sched_read,
    input logic             sched_gc_read_done_valid,
    input flash_read_done_t sched_gc_read_done,
    input logic             gc_sched_erase_valid,
    input logic             gc_sched_erase_ready,
    input logic             sched_gc_erase_done_valid,
    input erase_done_t      sched_gc_erase_done,
    input logic             gc_alloc_page_valid,
    input logic             gc_alloc_page_ready,
    input gc_page_t         gc_alloc_page,
    input logic             gc_alloc_map_hold,
    input logic             gc_gtd_lost_valid,
    input logic             gc_gtd_lost_ready,
    input gc_stat_t         gc_csr_stat
);

  // One block of immediate covers makes one assertion-control call into the Verilator
  // runtime per cycle, where every concurrent cover property made two of its own.
  always @(posedge clk) begin
    if (rst_n) begin
      // VICTIMS
      c_victim_data: cover (
        blk_gc_victim_valid && blk_gc_victim.found && blk_gc_victim.kind == VICTIM_DATA
      );
      c_victim_map: cover (
        blk_gc_victim_valid && blk_gc_victim.found && blk_gc_victim.kind == VICTIM_MAP
      );
      c_victim_cold: cover (
        blk_gc_victim_valid && blk_gc_victim.found && blk_gc_victim.kind == VICTIM_COLD
      );
      c_victim_without_summary: cover (
        blk_gc_victim_valid && blk_gc_victim.found && blk_gc_victim.summary_lost
      );
      c_victim_empty: cover (blk_gc_zero_valid);
      c_checkpoint_release: cover (blk_gc_release_valid && gc_blk_release_ready);

      // READS AND RELOCATION
      c_read_slot: cover (gc_sched_read_valid && gc_sched_read_ready && !gc_sched_read.whole_page);
      c_read_whole_page: cover (
        gc_sched_read_valid && gc_sched_read_ready && gc_sched_read.whole_page
      );
      c_read_failed: cover (sched_gc_read_done_valid && mm_read_failed(sched_gc_read_done.status));
      c_read_at_critical: cover (gc_sched_read_valid && blk_gc_free_count <= cfg.free_critical);
      c_relocate_data: cover (gc_alloc_page_valid && gc_alloc_page_ready && !gc_alloc_page.map);
      c_relocate_map: cover (gc_alloc_page_valid && gc_alloc_page_ready && gc_alloc_page.map);
      c_map_hold: cover (gc_alloc_map_hold);
      c_swap_lost: cover (gc_csr_stat.lost_swap);
      c_map_page_lost: cover (gc_gtd_lost_valid && gc_gtd_lost_ready);

      // ERASES
      c_erase: cover (gc_sched_erase_valid && gc_sched_erase_ready);
      c_erase_failed: cover (
        sched_gc_erase_done_valid && sched_gc_erase_done.status == FS_ERASE_FAIL
      );
      c_wear_swap: cover (gc_csr_stat.wear_swap);
      c_map_reserve_open: cover (gc_csr_stat.map_reserve_open);
    end
  end

endmodule
