// Cover points of the translation pipeline.
module mm_xlt_cover
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 cmd_xlt_req_valid,
    input logic                 xlt_cmd_rsp_valid,
    input xlt_rsp_t             xlt_cmd_rsp,
    input logic                 xlt_alloc_rsp_valid,
    input xlt_rsp_t             xlt_alloc_rsp,
    input logic                 xlt_gc_rsp_valid,
    input xlt_rsp_t             xlt_gc_rsp,
    input logic                 xlt_mshr_miss_valid,
    input xlt_miss_t            xlt_mshr_miss,
    input logic                 xlt_mshr_wb_valid,
    input logic                 xlt_mshr_unpark_valid,
    input logic [MM_MISS_W:0]   mshr_xlt_free_count,
    input logic                 alloc_xlt_release_valid,
    input logic                 alloc_xlt_release_ready
);

  // One block of immediate covers makes one assertion-control call into the Verilator
  // runtime per cycle, where every concurrent cover property made two of its own.
  always @(posedge clk) begin
    if (rst_n) begin
      // MISSES
      c_miss_take: cover (xlt_mshr_miss_valid && xlt_mshr_miss.kind == MISS_TAKE);
      c_miss_coalesce: cover (xlt_mshr_miss_valid && xlt_mshr_miss.kind == MISS_COALESCE);
      c_miss_park: cover (xlt_mshr_miss_valid && xlt_mshr_miss.kind == MISS_PARK);
      c_miss_trim: cover (
        xlt_mshr_miss_valid && xlt_mshr_miss.kind != MISS_PARK && xlt_mshr_miss.req.op == XOP_TRIM
      );
      c_unpark: cover (xlt_mshr_unpark_valid);
      c_miss_ids_used_up: cover (cmd_xlt_req_valid && mshr_xlt_free_count == '0);

      // WRITE-BACK AND RELEASE
      c_writeback_start: cover (xlt_mshr_wb_valid);
      c_release_held: cover (alloc_xlt_release_valid && !alloc_xlt_release_ready);

      // HOST LOOKUPS
      c_lookup_unmapped: cover (
        xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && xlt_cmd_rsp.entry == MM_ENTRY_UNMAPPED
      );
      c_lookup_buffered: cover (
        xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && xlt_cmd_rsp.entry.wb
      );
      c_lookup_flash: cover (
        xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && mm_entry_is_ppa(xlt_cmd_rsp.entry)
      );
      c_lookup_uncorrectable: cover (
        xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && xlt_cmd_rsp.entry == MM_ENTRY_UNC
      );

      // SWAPS
      // At mm_top the swaps of relocated slots come through the mm_alloc port, and the GC port only
      // carries the uncorrectable mark of a failed GC read.
      c_alloc_swap_lost: cover (
        xlt_alloc_rsp_valid && xlt_alloc_rsp.op == XOP_CAS && !xlt_alloc_rsp.cas_ok
      );
      c_gc_port_swap_done: cover (
        xlt_gc_rsp_valid && xlt_gc_rsp.op == XOP_CAS && xlt_gc_rsp.cas_ok
      );
      c_gc_port_swap_lost: cover (
        xlt_gc_rsp_valid && xlt_gc_rsp.op == XOP_CAS && !xlt_gc_rsp.cas_ok
      );
    end
  end

endmodule
