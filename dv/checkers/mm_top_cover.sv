// Cover points at the ports of mm_top and between its units.
module mm_top_cover
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         s_cmd_tvalid,
    input logic         s_cmd_tready,
    input logic         m_cpl_tvalid,
    input logic         m_cpl_tready,
    input logic [127:0] m_cpl_tdata,
    input logic         s_fs_tvalid,
    input logic         s_fs_tready,
    input logic [127:0] s_fs_tdata,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  1:0] m_axi_rresp,
    input logic         irq,

    input cfg_t             cfg,
    input logic [MM_SB_W:0] free_count,
    input irq_event_t       cmd_csr_irq,
    input irq_event_t       mshr_csr_irq,
    input irq_event_t       blk_csr_irq,
    input logic             alloc_blk_take_valid,
    input logic             alloc_blk_take_ready,
    input logic             ckpt_alloc_open_hold,
    input logic             cmd_ckpt_flush_valid,
    input logic             cmd_ckpt_flush_ready,
    input logic             ckpt_cmd_flush_done,
    input logic             blk_ckpt_grant_valid,
    input logic             alloc_ckpt_image_done_valid,
    input logic             alloc_ckpt_image_failed,
    input ckpt_stat_t       ckpt_csr_stat,
    input logic             csr_rebuild_start,
    input logic             rebuild_csr_done
);

  cpl_desc_t cpl;
  fs_desc_t  status;
  logic      cpl_accepted;
  logic      done_accepted;
  logic      status_accepted;

  assign cpl             = cpl_desc_t'(m_cpl_tdata);
  assign status          = fs_desc_t'(s_fs_tdata);
  assign cpl_accepted    = m_cpl_tvalid && m_cpl_tready;
  assign done_accepted   = cpl_accepted && cpl.kind == CPL_CMD_DONE;
  assign status_accepted = s_fs_tvalid && s_fs_tready;

  // Commands accepted and not yet done. The count has no reset, so that the first edge in reset
  // still sees the commands that the reset drops, and it starts from zero at time 0.
  int unsigned open_commands = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) open_commands <= 0;
    else open_commands <= open_commands + 32'(s_cmd_tvalid && s_cmd_tready) - 32'(done_accepted);
  end

  // One block of immediate covers makes one assertion-control call into the Verilator
  // runtime per cycle, where every concurrent cover property made two of its own.
  always @(posedge clk) begin
    if (rst_n) begin
      // COMPLETIONS
      c_read_buffered: cover (cpl_accepted && cpl.kind == CPL_READ_WB);
      c_read_zero: cover (cpl_accepted && cpl.kind == CPL_READ_ZERO);
      c_release: cover (cpl_accepted && cpl.kind == CPL_WB_RELEASE);
      c_done_ok: cover (done_accepted && cpl.status == ST_OK);
      c_done_uncorrectable: cover (done_accepted && cpl.status == ST_UNCORRECTABLE);
      c_done_range: cover (done_accepted && cpl.status == ST_RANGE);
      c_done_bad_opcode: cover (done_accepted && cpl.status == ST_BAD_OPCODE);
      c_done_zero_count: cover (done_accepted && cpl.status == ST_ZERO_COUNT);
      c_done_tag_busy: cover (done_accepted && cpl.status == ST_TAG_BUSY);
      c_flush_done: cover (ckpt_cmd_flush_done);
      c_flush_at_critical: cover (
        cmd_ckpt_flush_valid && cmd_ckpt_flush_ready && free_count <= cfg.free_critical
      );

      // FLASH STATUS
      c_status_program_fail: cover (status_accepted && status.status == FS_PROGRAM_FAIL);
      c_status_erase_fail: cover (status_accepted && status.status == FS_ERASE_FAIL);
      c_status_uncorrectable: cover (status_accepted && status.status == FS_UNCORRECTABLE);
      c_status_erased: cover (status_accepted && status.status == FS_ERASED);

      // INTERRUPTS AND DRAM ERRORS
      c_pool_empty: cover (blk_csr_irq.pool_empty);
      c_host_read_uncorrectable: cover (cmd_csr_irq.read_unc);
      c_map_read_uncorrectable: cover (mshr_csr_irq.map_unc);
      c_dram_error: cover (
        (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) ||
        (m_axi_rvalid && m_axi_rready && m_axi_rresp[1])
      );

      // SUPERBLOCKS AND CHECKPOINTS
      c_take_waiting: cover (alloc_blk_take_valid && !alloc_blk_take_ready);
      c_take_held_by_checkpoint: cover (alloc_blk_take_valid && ckpt_alloc_open_hold);
      c_checkpoint_superblock: cover (blk_ckpt_grant_valid);
      c_checkpoint_done: cover (ckpt_csr_stat.checkpoint);
      c_journal_full: cover (ckpt_csr_stat.full);
      c_image_unit_failed: cover (alloc_ckpt_image_done_valid && alloc_ckpt_image_failed);

      // REBUILD
      c_rebuild_start: cover (csr_rebuild_start);
    end
  end

  // EDGES AND RESET
  c_irq: cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_reset_commands_open: cover property (@(posedge clk) !rst_n && open_commands != 0);
  c_rebuild_done: cover property (@(posedge clk) disable iff (!rst_n) $rose(rebuild_csr_done));

endmodule
