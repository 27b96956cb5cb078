// Flash translation layer top level: unit instances and the nets between them.
module mm_top
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned CACHE_SLOTS = MM_CACHE_SLOTS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES
) (
    input logic clk,
    input logic rst_n,

    // COMMAND PORT
    input  logic         s_cmd_tvalid,
    output logic         s_cmd_tready,
    input  logic [127:0] s_cmd_tdata,

    // COMPLETION PORT
    output logic         m_cpl_tvalid,
    input  logic         m_cpl_tready,
    output logic [127:0] m_cpl_tdata,

    // FLASH WORK PORT
    output logic                    m_fw_tvalid,
    input  logic                    m_fw_tready,
    output logic [           127:0] m_fw_tdata,
    output logic                    m_fw_tlast,
    output logic [MM_CHANNEL_W-1:0] m_fw_tdest,

    // FLASH STATUS PORT
    input  logic         s_fs_tvalid,
    output logic         s_fs_tready,
    input  logic [127:0] s_fs_tdata,

    // DRAM PORT
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  MM_DRAM_ID_W-1:0] m_axi_awid,
    output logic [MM_DRAM_ADDR_W-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [MM_DRAM_DATA_W-1:0] m_axi_wdata,
    output logic [MM_DRAM_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [  MM_DRAM_ID_W-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [  MM_DRAM_ID_W-1:0] m_axi_arid,
    output logic [MM_DRAM_ADDR_W-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [  MM_DRAM_ID_W-1:0] m_axi_rid,
    input  logic [MM_DRAM_DATA_W-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,

    // REGISTER PORT
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic irq
);

  // GEOMETRY CHECK
  if (!mm_geometry_ok(
          CHANNELS, WAYS, PLANES, PAGES_PER_BLOCK, SUPERBLOCKS, CACHE_SLOTS, LOGICAL_PAGES
      )) begin : gen_geometry_error
    $error("mm_top: unsupported geometry");
  end

  // CONFIGURATION AND STATUS
  cfg_t                           cfg;
  logic                           csr_all_ready;
  logic                           csr_gtd_format;
  logic                           gtd_csr_format_done;
  logic                           csr_blk_format;
  logic                           blk_csr_format_done;
  dram_addr_t                     csr_blk_bad_table_base;
  bad_count_t                     csr_blk_bad_table_count;
  stat_t                          cmd_csr_stat;
  stat_t                          xlt_csr_stat;
  stat_t                          mshr_csr_stat;
  stat_t                          alloc_csr_stat;
  stat_t                          sched_csr_stat;
  irq_event_t                     cmd_csr_irq;
  irq_event_t                     mshr_csr_irq;
  irq_event_t                     blk_csr_irq;
  irq_event_t                     sched_csr_irq;
  logic                           cmd_csr_init_done;
  logic                           xlt_csr_init_done;
  logic                           mshr_csr_init_done;
  logic                           gtd_csr_init_done;
  logic                           blk_csr_init_done;
  logic                           alloc_csr_init_done;
  logic                           sched_csr_init_done;

  // REBUILD
  logic                           csr_rebuild_start;
  dram_addr_t                     csr_rebuild_base;
  logic                           rebuild_csr_busy;
  logic                           rebuild_csr_done;
  rebuild_result_t                rebuild_csr_result;
  logic                           rebuild_busy;
  logic                           rebuild_gtd_format;
  logic                           gtd_rebuild_format_done;
  logic                           rebuild_blk_format;
  logic                           blk_rebuild_format_done;
  logic                           blk_rebuild_load_done;
  logic                           rebuild_ckpt_head_set;
  rebuild_head_t                  rebuild_ckpt_head;
  logic                           rebuild_xlt_version_set;
  version_t                       rebuild_xlt_version;
  logic                           rebuild_xlt_wb_versions;
  logic                           rebuild_sched_table;
  logic                           blk_rebuild_sb_read_valid;
  sb_t                            blk_rebuild_sb_read;
  rebuild_sb_t                    rebuild_blk_sb_state;
  logic                           rebuild_blk_sb_erased;
  logic                           rebuild_blk_load;
  logic                           rebuild_dram_ar_valid;
  logic                           rebuild_dram_ar_ready;
  dram_a_t                        rebuild_dram_ar;
  logic                           dram_rebuild_r_valid;
  dram_r_t                        dram_rebuild_r;
  logic                           rebuild_dram_aw_valid;
  logic                           rebuild_dram_aw_ready;
  dram_a_t                        rebuild_dram_aw;
  logic                           rebuild_dram_w_valid;
  logic                           rebuild_dram_w_ready;
  dram_w_t                        rebuild_dram_w;
  logic                           dram_rebuild_b_valid;
  logic                           rebuild_sched_read_valid;
  logic                           rebuild_sched_read_ready;
  flash_read_t                    rebuild_sched_read;
  logic                           sched_rebuild_read_done_valid;
  logic                           rebuild_xlt_req_valid;
  logic                           rebuild_xlt_req_ready;
  xlt_req_t                       rebuild_xlt_req;
  logic                           xlt_rebuild_rsp_valid;
  logic                           rebuild_ckpt_lent;
  logic                           rebuild_mshr_hold;
  logic                           rebuild_mshr_writeback;
  logic                           ckpt_enable_hold;
  logic                           cmd_all_ready;
  cfg_t                           gc_cfg;
  logic                           rebuild_gc_lent;
  dram_b_t                        rebuild_b;
  logic                           mshr_reserve_hold;
  cfg_t                           xlt_cfg;

  // Shared paths after the rebuild switch
  logic                           client6_ar_valid;
  logic                           client6_ar_ready;
  dram_a_t                        client6_ar;
  logic                           client6_r_valid;
  dram_r_t                        client6_r;
  logic                           client6_aw_valid;
  logic                           client6_aw_ready;
  dram_a_t                        client6_aw;
  logic                           client6_w_valid;
  logic                           client6_w_ready;
  dram_w_t                        client6_w;
  logic                           client6_b_valid;
  dram_b_t                        client6_b;
  logic                           client5_aw_valid;
  logic                           client5_aw_ready;
  dram_a_t                        client5_aw;
  logic                           client5_w_valid;
  logic                           client5_w_ready;
  dram_w_t                        client5_w;
  logic                           client5_b_valid;
  dram_b_t                        client5_b;
  logic                           shared_sched_read_valid;
  logic                           shared_sched_read_ready;
  flash_read_t                    shared_sched_read;
  logic                           shared_read_done_valid;
  flash_read_done_t               shared_read_done;
  logic                           shared_xlt_req_valid;
  logic                           shared_xlt_req_ready;
  xlt_req_t                       shared_xlt_req;
  logic                           shared_xlt_rsp_valid;
  xlt_rsp_t                       shared_xlt_rsp;

  // TRANSLATION REQUESTS AND RESULTS
  logic                           cmd_xlt_req_valid;
  logic                           cmd_xlt_req_ready;
  xlt_req_t                       cmd_xlt_req;
  logic                           xlt_cmd_rsp_valid;
  xlt_rsp_t                       xlt_cmd_rsp;
  logic                           alloc_xlt_req_valid;
  logic                           alloc_xlt_req_ready;
  xlt_req_t                       alloc_xlt_req;
  logic                           xlt_alloc_rsp_valid;
  xlt_rsp_t                       xlt_alloc_rsp;

  // WRITE-BUFFER RECORDS AND RELEASES
  logic                           cmd_xlt_wbdone_valid;
  wb_slot_t                       cmd_xlt_wbdone_slot;
  logic                           alloc_xlt_release_valid;
  logic                           alloc_xlt_release_ready;
  wb_release_t                    alloc_xlt_release;
  logic                           xlt_cmd_release_valid;
  logic                           xlt_cmd_release_ready;
  wb_slot_t                       xlt_cmd_release_slot;

  // VALID-COUNT CHANGES
  logic                           xlt_blk_delta_valid;
  blk_delta_t                     xlt_blk_delta;
  logic                           blk_xlt_delta_afull;
  logic                           gtd_blk_delta_valid;
  blk_delta_t                     gtd_blk_delta;
  logic                           blk_gtd_delta_afull;
  logic                           gtd_blk_delta_kept;

  // HOST PAGES TO THE ALLOCATOR
  logic                           cmd_alloc_page_valid;
  host_page_t                     cmd_alloc_page;
  logic                           alloc_cmd_credit;
  logic                           cmd_alloc_flush;
  ring_epoch_t                    alloc_cmd_ring_epoch;
  logic                           cmd_alloc_accept_valid;
  ring_accept_t                   cmd_alloc_accept;

  // FLASH READS
  logic                           cmd_sched_read_valid;
  logic                           cmd_sched_read_ready;
  flash_read_t                    cmd_sched_read;
  logic                           sched_cmd_read_done_valid;
  flash_read_done_t               sched_cmd_read_done;
  logic                           mshr_sched_read_valid;
  logic                           mshr_sched_read_ready;
  flash_read_t                    mshr_sched_read;
  logic                           sched_mshr_read_done_valid;
  flash_read_done_t               sched_mshr_read_done;

  // DIRECTORY AND WRITE-BACK
  logic                           mshr_gtd_lookup_valid;
  logic                           mshr_gtd_lookup_ready;
  gtd_lookup_t                    mshr_gtd_lookup;
  logic                           gtd_mshr_loc_valid;
  gtd_loc_t                       gtd_mshr_loc;
  logic                           mshr_alloc_wb_valid;
  logic                           mshr_alloc_wb_ready;
  map_wb_t                        mshr_alloc_wb;
  logic                           alloc_gtd_update_valid;
  logic                           alloc_gtd_update_ready;
  map_update_t                    alloc_gtd_update;
  logic                           gtd_alloc_update_done_valid;
  logic                           gtd_mshr_wb_done_valid;
  map_wb_done_t                   gtd_mshr_wb_done;

  // PROGRAMS
  logic                           alloc_sched_prog_valid;
  logic                           alloc_sched_prog_ready;
  prog_req_t                      alloc_sched_prog;
  logic                           sched_alloc_beat_req_valid;
  logic                           sched_alloc_beat_req_ready;
  prog_beat_req_t                 sched_alloc_beat_req;
  logic                           alloc_sched_beat_valid;
  prog_beat_t                     alloc_sched_beat;
  logic                           sched_alloc_prog_done_valid;
  prog_done_t                     sched_alloc_prog_done;

  // SUPERBLOCKS AND PHYSICAL BLOCKS
  logic                           alloc_blk_take_valid;
  logic                           alloc_blk_take_ready;
  stream_e                        alloc_blk_take;
  logic                           blk_alloc_grant_valid;
  sb_grant_t                      blk_alloc_grant;
  logic                           alloc_blk_close_valid;
  sb_t                            alloc_blk_close;
  logic                           sched_blk_pblock_req_valid;
  logic                           sched_blk_pblock_req_ready;
  pblock_req_t                    sched_blk_pblock_req;
  logic                           blk_sched_pblock_rsp_valid;
  pblock_rsp_t                    blk_sched_pblock_rsp;
  logic             [  MM_SB_W:0] blk_sched_free_count;

  // DRAM CLIENT PORTS
  logic                           xlt_dram_ar_valid;
  logic                           xlt_dram_ar_ready;
  dram_a_t                        xlt_dram_ar;
  logic                           dram_xlt_r_valid;
  dram_r_t                        dram_xlt_r;
  logic                           xlt_dram_aw_valid;
  logic                           xlt_dram_aw_ready;
  dram_a_t                        xlt_dram_aw;
  logic                           xlt_dram_w_valid;
  logic                           xlt_dram_w_ready;
  dram_w_t                        xlt_dram_w;
  logic                           dram_xlt_b_valid;
  dram_b_t                        dram_xlt_b;

  logic                           mshr_dram_ar_valid;
  logic                           mshr_dram_ar_ready;
  dram_a_t                        mshr_dram_ar;
  logic                           dram_mshr_r_valid;
  dram_r_t                        dram_mshr_r;
  logic                           mshr_dram_aw_valid;
  logic                           mshr_dram_aw_ready;
  dram_a_t                        mshr_dram_aw;
  logic                           mshr_dram_w_valid;
  logic                           mshr_dram_w_ready;
  dram_w_t                        mshr_dram_w;
  logic                           dram_mshr_b_valid;
  dram_b_t                        dram_mshr_b;

  logic                           gtd_dram_ar_valid;
  logic                           gtd_dram_ar_ready;
  dram_a_t                        gtd_dram_ar;
  logic                           dram_gtd_r_valid;
  dram_r_t                        dram_gtd_r;
  logic                           gtd_dram_aw_valid;
  logic                           gtd_dram_aw_ready;
  dram_a_t                        gtd_dram_aw;
  logic                           gtd_dram_w_valid;
  logic                           gtd_dram_w_ready;
  dram_w_t                        gtd_dram_w;
  logic                           dram_gtd_b_valid;
  dram_b_t                        dram_gtd_b;

  logic                           blk_dram_ar_valid;
  logic                           blk_dram_ar_ready;
  dram_a_t                        blk_dram_ar;
  logic                           dram_blk_r_valid;
  dram_r_t                        dram_blk_r;
  logic                           blk_dram_aw_valid;
  logic                           blk_dram_aw_ready;
  dram_a_t                        blk_dram_aw;
  logic                           blk_dram_w_valid;
  logic                           blk_dram_w_ready;
  dram_w_t                        blk_dram_w;
  logic                           dram_blk_b_valid;
  dram_b_t                        dram_blk_b;

  logic                           alloc_dram_ar_valid;
  logic                           alloc_dram_ar_ready;
  dram_a_t                        alloc_dram_ar;
  logic                           dram_alloc_r_valid;
  dram_r_t                        dram_alloc_r;
  logic                           alloc_dram_aw_valid;
  logic                           alloc_dram_aw_ready;
  dram_a_t                        alloc_dram_aw;
  logic                           alloc_dram_w_valid;
  logic                           alloc_dram_w_ready;
  dram_w_t                        alloc_dram_w;
  logic                           dram_alloc_b_valid;
  dram_b_t                        dram_alloc_b;

  // GARBAGE COLLECTION
  logic                           gc_xlt_req_valid;
  logic                           gc_xlt_req_ready;
  xlt_req_t                       gc_xlt_req;
  logic                           xlt_gc_rsp_valid;
  xlt_rsp_t                       xlt_gc_rsp;
  logic                           gc_gtd_lookup_valid;
  logic                           gc_gtd_lookup_ready;
  gc_gtd_lookup_t                 gc_gtd_lookup;
  logic                           gtd_gc_loc_valid;
  gtd_gc_loc_t                    gtd_gc_loc;
  logic                           gc_gtd_lost_valid;
  logic                           gc_gtd_lost_ready;
  gc_map_lost_t                   gc_gtd_lost;
  logic                           gtd_gc_done_valid;
  gc_page_done_t                  gtd_gc_done;
  logic                           mshr_gtd_lost_valid;
  logic                           mshr_gtd_lost_ready;
  gc_map_lost_t                   mshr_gtd_lost;
  logic                           gtd_mshr_lost_done_valid;
  logic                           lost_gtd_valid;  // from mm_gc, or mm_mshr in a rebuild
  logic                           lost_gtd_ready;
  gc_map_lost_t                   lost_gtd;
  logic                           gtd_lost_done_valid;
  logic                           gc_alloc_page_valid;
  logic                           gc_alloc_page_ready;
  gc_page_t                       gc_alloc_page;
  logic                           alloc_gc_done_valid;
  gc_page_done_t                  alloc_gc_done;
  logic                           gc_alloc_map_hold;
  logic             [        1:0] gc_alloc_moving;
  logic                           gc_sched_read_valid;
  logic                           gc_sched_read_ready;
  flash_read_t                    gc_sched_read;
  logic                           sched_gc_read_done_valid;
  flash_read_done_t               sched_gc_read_done;
  logic                           gc_sched_erase_valid;
  logic                           gc_sched_erase_ready;
  erase_req_t                     gc_sched_erase;
  logic                           sched_gc_erase_done_valid;
  erase_done_t                    sched_gc_erase_done;
  blk_gc_status_t                 blk_gc_status;
  logic                           gc_blk_victim_req_valid;
  logic                           gc_blk_victim_req_ready;
  victim_kind_e                   gc_blk_victim_req;
  logic                           blk_gc_victim_valid;
  gc_victim_t                     blk_gc_victim;
  logic                           blk_gc_zero_valid;
  sb_t                            blk_gc_zero;
  logic                           gc_blk_clear_valid;
  logic                           gc_blk_clear_ready;
  sb_t                            gc_blk_clear;
  logic                           gc_blk_fence_valid;
  logic                           gc_blk_fence_ready;
  sb_t                            gc_blk_fence;
  logic                           blk_gc_fence_done_valid;
  sb_t                            blk_gc_fence_done;
  logic                           gc_blk_erased_valid;
  logic                           gc_blk_erased_ready;
  gc_erased_t                     gc_blk_erased;
  gc_stat_t                       gc_csr_stat;
  irq_event_t                     gc_csr_irq;
  logic                           gc_csr_init_done;
  logic                           csr_gc_format_busy;
  logic                           gc_csr_idle;
  // Read by the journal writer once it is connected
  /* verilator lint_off UNUSEDSIGNAL */
  journal_event_t                 gc_ckpt_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           gc_ckpt_event_valid;
  logic                           gc_ckpt_event_ready;
  logic                           ckpt_gc_event_ack;
  logic                           gc_ckpt_mark_valid;
  logic                           gc_ckpt_mark_ready;
  journal_event_t                 gc_ckpt_mark;
  logic                           ckpt_gc_mark_ack;
  logic                           gtd_ckpt_event_valid;
  logic                           gtd_ckpt_event_ready;
  journal_event_t                 gtd_ckpt_event;
  logic                           ckpt_gtd_event_ack;

  // FAILURE HANDLING
  logic                           alloc_fail_prog_valid;
  fail_prog_t                     alloc_fail_prog;
  logic                           fail_alloc_answer_valid;
  fail_answer_t                   fail_alloc_answer;
  logic                           gc_fail_erase_valid;
  fail_erase_t                    gc_fail_erase;
  logic                           fail_blk_remap_valid;
  logic                           fail_blk_remap_ready;
  fail_remap_t                    fail_blk_remap;
  logic                           blk_fail_remap_entry_valid;
  logic                           fail_blk_remap_write;
  logic                           blk_fail_remap_done_valid;
  remap_result_e                  blk_fail_remap_done;
  blk_map_t                       blk_fail_remap_map;
  logic                           fail_blk_retire_valid;
  sb_t                            fail_blk_retire;
  logic                           fail_blk_summary_valid;
  sb_t                            fail_blk_summary;
  logic                           fail_blk_busy;
  logic                           blk_fail_format_start;
  logic                           blk_fail_factory_valid;
  blk_spare_t                     blk_fail_factory;
  logic                           blk_fail_retired_valid;
  sb_t                            blk_fail_retired;
  logic                           fail_blk_retired_ack;
  logic                           fail_ckpt_event_valid;
  journal_event_t                 fail_ckpt_event;
  logic                           fail_ckpt_event_ready;
  logic                           ckpt_fail_event_ack;
  fail_stat_t                     fail_csr_stat;
  logic                           fail_csr_irq;

  // LOCATION EPOCHS
  epoch_t                         blk_epoch;
  epoch_event_t                   xlt_blk_epoch_inc;
  epoch_event_t                   gtd_blk_epoch_inc;
  epoch_event_t     [        1:0] cmd_blk_epoch_dec;
  epoch_event_t     [        1:0] mshr_blk_epoch_dec;

  logic                           gc_dram_ar_valid;
  logic                           gc_dram_ar_ready;
  dram_a_t                        gc_dram_ar;
  logic                           dram_gc_r_valid;
  dram_r_t                        dram_gc_r;
  logic                           gc_dram_aw_valid;
  logic                           gc_dram_aw_ready;
  dram_a_t                        gc_dram_aw;
  logic                           gc_dram_w_valid;
  logic                           gc_dram_w_ready;
  dram_w_t                        gc_dram_w;
  logic                           dram_gc_b_valid;
  dram_b_t                        dram_gc_b;
  logic                           ckpt_dram_ar_valid;
  logic                           ckpt_dram_ar_ready;
  dram_a_t                        ckpt_dram_ar;
  logic                           dram_ckpt_r_valid;
  dram_r_t                        dram_ckpt_r;
  logic                           ckpt_dram_aw_valid;
  logic                           ckpt_dram_aw_ready;
  dram_a_t                        ckpt_dram_aw;
  logic                           ckpt_dram_w_valid;
  logic                           ckpt_dram_w_ready;
  dram_w_t                        ckpt_dram_w;
  logic                           dram_ckpt_b_valid;
  dram_b_t                        dram_ckpt_b;

  // JOURNAL
  logic                           cmd_ckpt_event_valid;
  logic                           cmd_ckpt_event_ready;
  journal_event_t                 cmd_ckpt_event;
  logic                           ckpt_cmd_event_ack;
  logic                           mshr_ckpt_event_valid;
  logic                           mshr_ckpt_event_ready;
  journal_event_t                 mshr_ckpt_event;
  logic                           ckpt_mshr_event_ack;
  logic                           alloc_ckpt_event_valid;
  logic                           alloc_ckpt_event_ready;
  journal_event_t                 alloc_ckpt_event;
  logic                           ckpt_alloc_event_ack;
  logic                           ckpt_alloc_open_hold;
  logic                           ckpt_gtd_fence;
  logic                           gtd_ckpt_fenced;
  logic                           blk_ckpt_settled;
  logic                           ckpt_blk_take_valid;
  logic                           ckpt_blk_take_ready;
  logic                           blk_ckpt_grant_valid;
  sb_t                            blk_ckpt_grant;
  logic                           ckpt_blk_release_valid;
  logic                           ckpt_blk_release_ready;
  sb_t                            ckpt_blk_release;
  logic                           blk_gc_release_valid;
  logic                           gc_blk_release_ready;
  gc_victim_t                     blk_gc_release;
  logic                           ckpt_alloc_image_valid;
  logic                           ckpt_alloc_image_ready;
  image_unit_t                    ckpt_alloc_image;
  logic                           alloc_ckpt_image_done_valid;
  logic                           alloc_ckpt_image_failed;
  logic                           alloc_ckpt_image_fail_busy;
  logic                           alloc_ckpt_image_no_spare;
  logic                           cmd_ckpt_flush_valid;
  logic                           cmd_ckpt_flush_ready;
  logic                           ckpt_cmd_flush_done;
  logic                           ckpt_mshr_writeback;
  logic                           mshr_ckpt_writeback_done;
  logic                           ckpt_mshr_flush_valid;
  logic                           ckpt_mshr_flush_ready;
  logic                           mshr_ckpt_flush_done_valid;
  logic                           ckpt_mshr_reserve;
  version_t                       xlt_ckpt_version;
  journal_seq_t                   csr_ckpt_reserve;
  ckpt_stat_t                     ckpt_csr_stat;
  journal_seq_t                   ckpt_csr_fill;
  logic                           ckpt_csr_clearing;
  logic                           ckpt_csr_settled;
  logic                           alloc_csr_settled;
  logic                           xlt_csr_clearing;

  // MAP CACHE INTERNAL
  logic                           mshr_xlt_op_valid;
  logic                           mshr_xlt_op_ready;
  mshr_op_t                       mshr_xlt_op;
  logic             [MM_MISS_W:0] mshr_xlt_free_count;
  miss_id_t                       mshr_xlt_free_id;
  logic                           mshr_xlt_init_done;
  logic                           mshr_xlt_sweep_only;
  logic                           xlt_mshr_free_pop;
  logic                           xlt_mshr_miss_valid;
  xlt_miss_t                      xlt_mshr_miss;
  logic                           xlt_mshr_wb_valid;
  map_wb_t                        xlt_mshr_wb;
  logic                           xlt_mshr_unpark_valid;
  cslot_t                         xlt_mshr_unpark;
  logic                           xlt_mshr_fill_ack;
  logic                           xlt_mshr_sweep_valid;
  map_sweep_t                     xlt_mshr_sweep;
  fence_t                         xlt_mshr_ring_head;
  fence_t                         xlt_mshr_ring_tail;

  // UNITS
  mm_cmd #(
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .cmd_xlt_req_valid(cmd_xlt_req_valid),
      .cmd_xlt_req_ready(cmd_xlt_req_ready),
      .cmd_xlt_req(cmd_xlt_req),
      .xlt_cmd_rsp_valid(xlt_cmd_rsp_valid),
      .xlt_cmd_rsp(xlt_cmd_rsp),
      .cmd_xlt_wbdone_valid(cmd_xlt_wbdone_valid),
      .cmd_xlt_wbdone_slot(cmd_xlt_wbdone_slot),
      .xlt_cmd_release_valid(xlt_cmd_release_valid),
      .xlt_cmd_release_ready(xlt_cmd_release_ready),
      .xlt_cmd_release_slot(xlt_cmd_release_slot),
      .cmd_sched_read_valid(cmd_sched_read_valid),
      .cmd_sched_read_ready(cmd_sched_read_ready),
      .cmd_sched_read(cmd_sched_read),
      .sched_cmd_read_done_valid(sched_cmd_read_done_valid),
      .sched_cmd_read_done(sched_cmd_read_done),
      .cmd_alloc_page_valid(cmd_alloc_page_valid),
      .cmd_alloc_page(cmd_alloc_page),
      .alloc_cmd_credit(alloc_cmd_credit),
      .cmd_alloc_flush(cmd_alloc_flush),
      .alloc_cmd_ring_epoch(alloc_cmd_ring_epoch),
      .cmd_alloc_accept_valid(cmd_alloc_accept_valid),
      .cmd_alloc_accept(cmd_alloc_accept),
      .cmd_blk_epoch_dec(cmd_blk_epoch_dec),
      .csr_all_ready(cmd_all_ready),
      .cmd_ckpt_event_valid(cmd_ckpt_event_valid),
      .cmd_ckpt_event_ready(cmd_ckpt_event_ready),
      .cmd_ckpt_event(cmd_ckpt_event),
      .ckpt_cmd_event_ack(ckpt_cmd_event_ack),
      .cmd_ckpt_flush_valid(cmd_ckpt_flush_valid),
      .cmd_ckpt_flush_ready(cmd_ckpt_flush_ready),
      .ckpt_cmd_flush_done(ckpt_cmd_flush_done),
      .cmd_csr_stat(cmd_csr_stat),
      .cmd_csr_irq(cmd_csr_irq),
      .cmd_csr_init_done(cmd_csr_init_done)
  );

  mm_xlt #(
      .CACHE_SLOTS  (CACHE_SLOTS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_xlt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(xlt_cfg),
      .cmd_xlt_req_valid(cmd_xlt_req_valid),
      .cmd_xlt_req_ready(cmd_xlt_req_ready),
      .cmd_xlt_req(cmd_xlt_req),
      .alloc_xlt_req_valid(alloc_xlt_req_valid),
      .alloc_xlt_req_ready(alloc_xlt_req_ready),
      .alloc_xlt_req(alloc_xlt_req),
      .gc_xlt_req_valid(shared_xlt_req_valid),
      .gc_xlt_req_ready(shared_xlt_req_ready),
      .gc_xlt_req(shared_xlt_req),
      .xlt_cmd_rsp_valid(xlt_cmd_rsp_valid),
      .xlt_cmd_rsp(xlt_cmd_rsp),
      .xlt_alloc_rsp_valid(xlt_alloc_rsp_valid),
      .xlt_alloc_rsp(xlt_alloc_rsp),
      .xlt_gc_rsp_valid(shared_xlt_rsp_valid),
      .xlt_gc_rsp(shared_xlt_rsp),
      .cmd_xlt_wbdone_valid(cmd_xlt_wbdone_valid),
      .cmd_xlt_wbdone_slot(cmd_xlt_wbdone_slot),
      .alloc_xlt_release_valid(alloc_xlt_release_valid),
      .alloc_xlt_release_ready(alloc_xlt_release_ready),
      .alloc_xlt_release(alloc_xlt_release),
      .xlt_cmd_release_valid(xlt_cmd_release_valid),
      .xlt_cmd_release_ready(xlt_cmd_release_ready),
      .xlt_cmd_release_slot(xlt_cmd_release_slot),
      .xlt_blk_delta_valid(xlt_blk_delta_valid),
      .xlt_blk_delta(xlt_blk_delta),
      .blk_xlt_delta_afull(blk_xlt_delta_afull),
      .blk_epoch(blk_epoch),
      .xlt_blk_epoch_inc(xlt_blk_epoch_inc),
      .xlt_dram_ar_valid(xlt_dram_ar_valid),
      .xlt_dram_ar_ready(xlt_dram_ar_ready),
      .xlt_dram_ar(xlt_dram_ar),
      .dram_xlt_r_valid(dram_xlt_r_valid),
      .dram_xlt_r(dram_xlt_r),
      .xlt_dram_aw_valid(xlt_dram_aw_valid),
      .xlt_dram_aw_ready(xlt_dram_aw_ready),
      .xlt_dram_aw(xlt_dram_aw),
      .xlt_dram_w_valid(xlt_dram_w_valid),
      .xlt_dram_w_ready(xlt_dram_w_ready),
      .xlt_dram_w(xlt_dram_w),
      .dram_xlt_b_valid(dram_xlt_b_valid),
      .dram_xlt_b(dram_xlt_b),
      // MAP CACHE INTERNAL PORTS
      .mshr_xlt_op_valid(mshr_xlt_op_valid),
      .mshr_xlt_op_ready(mshr_xlt_op_ready),
      .mshr_xlt_op(mshr_xlt_op),
      .mshr_xlt_free_count(mshr_xlt_free_count),
      .mshr_xlt_free_id(mshr_xlt_free_id),
      .mshr_xlt_init_done(mshr_xlt_init_done),
      .mshr_xlt_sweep_only(mshr_xlt_sweep_only),
      .xlt_mshr_free_pop(xlt_mshr_free_pop),
      .xlt_mshr_miss_valid(xlt_mshr_miss_valid),
      .xlt_mshr_miss(xlt_mshr_miss),
      .xlt_mshr_wb_valid(xlt_mshr_wb_valid),
      .xlt_mshr_wb(xlt_mshr_wb),
      .xlt_mshr_unpark_valid(xlt_mshr_unpark_valid),
      .xlt_mshr_unpark(xlt_mshr_unpark),
      .xlt_mshr_fill_ack(xlt_mshr_fill_ack),
      .xlt_mshr_sweep_valid(xlt_mshr_sweep_valid),
      .xlt_mshr_sweep(xlt_mshr_sweep),
      .xlt_mshr_ring_head(xlt_mshr_ring_head),
      .xlt_mshr_ring_tail(xlt_mshr_ring_tail),
      // END MAP CACHE INTERNAL PORTS
      .xlt_csr_init_done(xlt_csr_init_done),
      .csr_xlt_format(csr_blk_format),
      .xlt_csr_clearing(xlt_csr_clearing),
      .xlt_csr_stat(xlt_csr_stat),
      .xlt_ckpt_version(xlt_ckpt_version),
      .rebuild_xlt_version_set(rebuild_xlt_version_set),
      .rebuild_xlt_version(rebuild_xlt_version),
      .rebuild_xlt_wb_versions(rebuild_xlt_wb_versions)
  );

  mm_mshr #(
      .CACHE_SLOTS(CACHE_SLOTS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      // MAP CACHE INTERNAL PORTS
      .mshr_xlt_op_valid(mshr_xlt_op_valid),
      .mshr_xlt_op_ready(mshr_xlt_op_ready),
      .mshr_xlt_op(mshr_xlt_op),
      .mshr_xlt_free_count(mshr_xlt_free_count),
      .mshr_xlt_free_id(mshr_xlt_free_id),
      .mshr_xlt_init_done(mshr_xlt_init_done),
      .mshr_xlt_sweep_only(mshr_xlt_sweep_only),
      .xlt_mshr_free_pop(xlt_mshr_free_pop),
      .xlt_mshr_miss_valid(xlt_mshr_miss_valid),
      .xlt_mshr_miss(xlt_mshr_miss),
      .xlt_mshr_wb_valid(xlt_mshr_wb_valid),
      .xlt_mshr_wb(xlt_mshr_wb),
      .xlt_mshr_unpark_valid(xlt_mshr_unpark_valid),
      .xlt_mshr_unpark(xlt_mshr_unpark),
      .xlt_mshr_fill_ack(xlt_mshr_fill_ack),
      .xlt_mshr_sweep_valid(xlt_mshr_sweep_valid),
      .xlt_mshr_sweep(xlt_mshr_sweep),
      .xlt_mshr_ring_head(xlt_mshr_ring_head),
      .xlt_mshr_ring_tail(xlt_mshr_ring_tail),
      // END MAP CACHE INTERNAL PORTS
      .mshr_csr_init_done(mshr_csr_init_done),
      .mshr_gtd_lookup_valid(mshr_gtd_lookup_valid),
      .mshr_gtd_lookup_ready(mshr_gtd_lookup_ready),
      .mshr_gtd_lookup(mshr_gtd_lookup),
      .gtd_mshr_loc_valid(gtd_mshr_loc_valid),
      .gtd_mshr_loc(gtd_mshr_loc),
      .mshr_sched_read_valid(mshr_sched_read_valid),
      .mshr_sched_read_ready(mshr_sched_read_ready),
      .mshr_sched_read(mshr_sched_read),
      .sched_mshr_read_done_valid(sched_mshr_read_done_valid),
      .sched_mshr_read_done(sched_mshr_read_done),
      .mshr_alloc_wb_valid(mshr_alloc_wb_valid),
      .mshr_alloc_wb_ready(mshr_alloc_wb_ready),
      .mshr_alloc_wb(mshr_alloc_wb),
      .gtd_mshr_wb_done_valid(gtd_mshr_wb_done_valid),
      .gtd_mshr_wb_done(gtd_mshr_wb_done),
      .mshr_ckpt_event_valid(mshr_ckpt_event_valid),
      .mshr_ckpt_event_ready(mshr_ckpt_event_ready),
      .mshr_ckpt_event(mshr_ckpt_event),
      .ckpt_mshr_event_ack(ckpt_mshr_event_ack),
      .ckpt_mshr_flush_valid(ckpt_mshr_flush_valid),
      .ckpt_mshr_flush_ready(ckpt_mshr_flush_ready),
      .mshr_ckpt_flush_done_valid(mshr_ckpt_flush_done_valid),
      .ckpt_mshr_reserve(mshr_reserve_hold),
      .rebuild_mshr_hold(rebuild_mshr_hold),
      .mshr_gtd_lost_valid(mshr_gtd_lost_valid),
      .mshr_gtd_lost_ready(mshr_gtd_lost_ready),
      .mshr_gtd_lost(mshr_gtd_lost),
      .gtd_mshr_lost_done_valid(gtd_mshr_lost_done_valid),
      .xlt_mshr_version(xlt_ckpt_version),
      .mshr_blk_epoch_dec(mshr_blk_epoch_dec),
      .mshr_dram_ar_valid(mshr_dram_ar_valid),
      .mshr_dram_ar_ready(mshr_dram_ar_ready),
      .mshr_dram_ar(mshr_dram_ar),
      .dram_mshr_r_valid(dram_mshr_r_valid),
      .dram_mshr_r(dram_mshr_r),
      .mshr_dram_aw_valid(mshr_dram_aw_valid),
      .mshr_dram_aw_ready(mshr_dram_aw_ready),
      .mshr_dram_aw(mshr_dram_aw),
      .mshr_dram_w_valid(mshr_dram_w_valid),
      .mshr_dram_w_ready(mshr_dram_w_ready),
      .mshr_dram_w(mshr_dram_w),
      .dram_mshr_b_valid(dram_mshr_b_valid),
      .dram_mshr_b(dram_mshr_b),
      .mshr_csr_stat(mshr_csr_stat),
      .mshr_csr_irq(mshr_csr_irq)
  );

  mm_gtd #(
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_gtd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .mshr_gtd_lookup_valid(mshr_gtd_lookup_valid),
      .mshr_gtd_lookup_ready(mshr_gtd_lookup_ready),
      .mshr_gtd_lookup(mshr_gtd_lookup),
      .gtd_mshr_loc_valid(gtd_mshr_loc_valid),
      .gtd_mshr_loc(gtd_mshr_loc),
      .alloc_gtd_update_valid(alloc_gtd_update_valid),
      .alloc_gtd_update_ready(alloc_gtd_update_ready),
      .alloc_gtd_update(alloc_gtd_update),
      .gtd_mshr_wb_done_valid(gtd_mshr_wb_done_valid),
      .gtd_mshr_wb_done(gtd_mshr_wb_done),
      .gtd_alloc_update_done_valid(gtd_alloc_update_done_valid),
      .gc_gtd_lookup_valid(gc_gtd_lookup_valid),
      .gc_gtd_lookup_ready(gc_gtd_lookup_ready),
      .gc_gtd_lookup(gc_gtd_lookup),
      .gtd_gc_loc_valid(gtd_gc_loc_valid),
      .gtd_gc_loc(gtd_gc_loc),
      .gc_gtd_lost_valid(lost_gtd_valid),
      .gc_gtd_lost_ready(lost_gtd_ready),
      .gc_gtd_lost(lost_gtd),
      .gtd_gc_done_valid(gtd_lost_done_valid),
      .gtd_gc_done(gtd_gc_done),
      .blk_epoch(blk_epoch),
      .gtd_blk_epoch_inc(gtd_blk_epoch_inc),
      .gtd_blk_delta_valid(gtd_blk_delta_valid),
      .gtd_blk_delta(gtd_blk_delta),
      .blk_gtd_delta_afull(blk_gtd_delta_afull),
      .csr_gtd_format(csr_gtd_format),
      .gtd_csr_format_done(gtd_csr_format_done),
      .rebuild_gtd_format(rebuild_gtd_format),
      .gtd_rebuild_format_done(gtd_rebuild_format_done),
      .gtd_dram_ar_valid(gtd_dram_ar_valid),
      .gtd_dram_ar_ready(gtd_dram_ar_ready),
      .gtd_dram_ar(gtd_dram_ar),
      .dram_gtd_r_valid(dram_gtd_r_valid),
      .dram_gtd_r(dram_gtd_r),
      .gtd_dram_aw_valid(gtd_dram_aw_valid),
      .gtd_dram_aw_ready(gtd_dram_aw_ready),
      .gtd_dram_aw(gtd_dram_aw),
      .gtd_dram_w_valid(gtd_dram_w_valid),
      .gtd_dram_w_ready(gtd_dram_w_ready),
      .gtd_dram_w(gtd_dram_w),
      .dram_gtd_b_valid(dram_gtd_b_valid),
      .dram_gtd_b(dram_gtd_b),
      .gtd_csr_init_done(gtd_csr_init_done),
      .gtd_ckpt_event_valid(gtd_ckpt_event_valid),
      .gtd_ckpt_event_ready(gtd_ckpt_event_ready),
      .gtd_ckpt_event(gtd_ckpt_event),
      .ckpt_gtd_event_ack(ckpt_gtd_event_ack),
      .ckpt_gtd_fence(ckpt_gtd_fence),
      .gtd_ckpt_fenced(gtd_ckpt_fenced),
      .xlt_gtd_version(xlt_ckpt_version)
  );

  mm_alloc #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .cmd_alloc_page_valid(cmd_alloc_page_valid),
      .cmd_alloc_page(cmd_alloc_page),
      .alloc_cmd_credit(alloc_cmd_credit),
      .cmd_alloc_flush(cmd_alloc_flush),
      .alloc_cmd_ring_epoch(alloc_cmd_ring_epoch),
      .cmd_alloc_accept_valid(cmd_alloc_accept_valid),
      .cmd_alloc_accept(cmd_alloc_accept),
      .alloc_xlt_req_valid(alloc_xlt_req_valid),
      .alloc_xlt_req_ready(alloc_xlt_req_ready),
      .alloc_xlt_req(alloc_xlt_req),
      .xlt_alloc_rsp_valid(xlt_alloc_rsp_valid),
      .xlt_alloc_rsp(xlt_alloc_rsp),
      .alloc_xlt_release_valid(alloc_xlt_release_valid),
      .alloc_xlt_release_ready(alloc_xlt_release_ready),
      .alloc_xlt_release(alloc_xlt_release),
      .mshr_alloc_wb_valid(mshr_alloc_wb_valid),
      .mshr_alloc_wb_ready(mshr_alloc_wb_ready),
      .mshr_alloc_wb(mshr_alloc_wb),
      .alloc_gtd_update_valid(alloc_gtd_update_valid),
      .alloc_gtd_update_ready(alloc_gtd_update_ready),
      .alloc_gtd_update(alloc_gtd_update),
      .gtd_alloc_update_done_valid(gtd_alloc_update_done_valid),
      .gc_alloc_page_valid(gc_alloc_page_valid),
      .gc_alloc_page_ready(gc_alloc_page_ready),
      .gc_alloc_page(gc_alloc_page),
      .alloc_gc_done_valid(alloc_gc_done_valid),
      .alloc_gc_done(alloc_gc_done),
      .gc_alloc_map_hold(gc_alloc_map_hold),
      .gc_alloc_moving(gc_alloc_moving),
      .alloc_sched_prog_valid(alloc_sched_prog_valid),
      .alloc_sched_prog_ready(alloc_sched_prog_ready),
      .alloc_sched_prog(alloc_sched_prog),
      .sched_alloc_beat_req_valid(sched_alloc_beat_req_valid),
      .sched_alloc_beat_req_ready(sched_alloc_beat_req_ready),
      .sched_alloc_beat_req(sched_alloc_beat_req),
      .alloc_sched_beat_valid(alloc_sched_beat_valid),
      .alloc_sched_beat(alloc_sched_beat),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done(sched_alloc_prog_done),
      .alloc_fail_prog_valid(alloc_fail_prog_valid),
      .alloc_fail_prog(alloc_fail_prog),
      .fail_alloc_answer_valid(fail_alloc_answer_valid),
      .fail_alloc_answer(fail_alloc_answer),
      .alloc_blk_take_valid(alloc_blk_take_valid),
      .alloc_blk_take_ready(alloc_blk_take_ready),
      .alloc_blk_take(alloc_blk_take),
      .blk_alloc_grant_valid(blk_alloc_grant_valid),
      .blk_alloc_grant(blk_alloc_grant),
      .alloc_blk_close_valid(alloc_blk_close_valid),
      .alloc_blk_close(alloc_blk_close),
      .alloc_ckpt_event_valid(alloc_ckpt_event_valid),
      .alloc_ckpt_event_ready(alloc_ckpt_event_ready),
      .alloc_ckpt_event(alloc_ckpt_event),
      .ckpt_alloc_event_ack(ckpt_alloc_event_ack),
      .ckpt_alloc_open_hold(ckpt_alloc_open_hold),
      .ckpt_alloc_image_valid(ckpt_alloc_image_valid),
      .ckpt_alloc_image_ready(ckpt_alloc_image_ready),
      .ckpt_alloc_image(ckpt_alloc_image),
      .alloc_ckpt_image_done_valid(alloc_ckpt_image_done_valid),
      .alloc_ckpt_image_failed(alloc_ckpt_image_failed),
      .alloc_ckpt_image_fail_busy(alloc_ckpt_image_fail_busy),
      .alloc_ckpt_image_no_spare(alloc_ckpt_image_no_spare),
      .alloc_dram_ar_valid(alloc_dram_ar_valid),
      .alloc_dram_ar_ready(alloc_dram_ar_ready),
      .alloc_dram_ar(alloc_dram_ar),
      .dram_alloc_r_valid(dram_alloc_r_valid),
      .dram_alloc_r(dram_alloc_r),
      .alloc_dram_aw_valid(alloc_dram_aw_valid),
      .alloc_dram_aw_ready(alloc_dram_aw_ready),
      .alloc_dram_aw(alloc_dram_aw),
      .alloc_dram_w_valid(alloc_dram_w_valid),
      .alloc_dram_w_ready(alloc_dram_w_ready),
      .alloc_dram_w(alloc_dram_w),
      .dram_alloc_b_valid(dram_alloc_b_valid),
      .dram_alloc_b(dram_alloc_b),
      .alloc_csr_stat(alloc_csr_stat),
      .alloc_csr_init_done(alloc_csr_init_done),
      .alloc_csr_settled(alloc_csr_settled),
      .csr_alloc_format(csr_blk_format)
  );

  mm_blk #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_blk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .xlt_blk_delta_valid(xlt_blk_delta_valid),
      .xlt_blk_delta(xlt_blk_delta),
      .blk_xlt_delta_afull(blk_xlt_delta_afull),
      .gtd_blk_delta_valid(gtd_blk_delta_kept),
      .gtd_blk_delta(gtd_blk_delta),
      .blk_gtd_delta_afull(blk_gtd_delta_afull),
      .alloc_blk_take_valid(alloc_blk_take_valid),
      .alloc_blk_take_ready(alloc_blk_take_ready),
      .alloc_blk_take(alloc_blk_take),
      .blk_alloc_grant_valid(blk_alloc_grant_valid),
      .blk_alloc_grant(blk_alloc_grant),
      .alloc_blk_close_valid(alloc_blk_close_valid),
      .alloc_blk_close(alloc_blk_close),
      .ckpt_blk_take_valid(ckpt_blk_take_valid),
      .ckpt_blk_take_ready(ckpt_blk_take_ready),
      .blk_ckpt_grant_valid(blk_ckpt_grant_valid),
      .blk_ckpt_grant(blk_ckpt_grant),
      .ckpt_blk_release_valid(ckpt_blk_release_valid),
      .ckpt_blk_release_ready(ckpt_blk_release_ready),
      .ckpt_blk_release(ckpt_blk_release),
      .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
      .sched_blk_pblock_req(sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp(blk_sched_pblock_rsp),
      .blk_sched_free_count(blk_sched_free_count),
      .blk_gc_status(blk_gc_status),
      .gc_blk_victim_req_valid(gc_blk_victim_req_valid),
      .gc_blk_victim_req_ready(gc_blk_victim_req_ready),
      .gc_blk_victim_req(gc_blk_victim_req),
      .blk_gc_victim_valid(blk_gc_victim_valid),
      .blk_gc_victim(blk_gc_victim),
      .blk_gc_zero_valid(blk_gc_zero_valid),
      .blk_gc_zero(blk_gc_zero),
      .blk_ckpt_settled(blk_ckpt_settled),
      .blk_gc_release_valid(blk_gc_release_valid),
      .gc_blk_release_ready(gc_blk_release_ready),
      .blk_gc_release(blk_gc_release),
      .gc_blk_clear_valid(gc_blk_clear_valid),
      .gc_blk_clear_ready(gc_blk_clear_ready),
      .gc_blk_clear(gc_blk_clear),
      .gc_blk_fence_valid(gc_blk_fence_valid),
      .gc_blk_fence_ready(gc_blk_fence_ready),
      .gc_blk_fence(gc_blk_fence),
      .blk_gc_fence_done_valid(blk_gc_fence_done_valid),
      .blk_gc_fence_done(blk_gc_fence_done),
      .gc_blk_erased_valid(gc_blk_erased_valid),
      .gc_blk_erased_ready(gc_blk_erased_ready),
      .gc_blk_erased(gc_blk_erased),
      .fail_blk_busy(fail_blk_busy),
      .fail_blk_remap_valid(fail_blk_remap_valid),
      .fail_blk_remap_ready(fail_blk_remap_ready),
      .fail_blk_remap(fail_blk_remap),
      .blk_fail_remap_entry_valid(blk_fail_remap_entry_valid),
      .fail_blk_remap_write(fail_blk_remap_write),
      .blk_fail_remap_done_valid(blk_fail_remap_done_valid),
      .blk_fail_remap_done(blk_fail_remap_done),
      .blk_fail_remap_map(blk_fail_remap_map),
      .fail_blk_retire_valid(fail_blk_retire_valid),
      .fail_blk_retire(fail_blk_retire),
      .fail_blk_summary_valid(fail_blk_summary_valid),
      .fail_blk_summary(fail_blk_summary),
      .blk_fail_format_start(blk_fail_format_start),
      .blk_fail_factory_valid(blk_fail_factory_valid),
      .blk_fail_factory(blk_fail_factory),
      .blk_fail_retired_valid(blk_fail_retired_valid),
      .blk_fail_retired(blk_fail_retired),
      .fail_blk_retired_ack(fail_blk_retired_ack),
      .blk_epoch(blk_epoch),
      .xlt_blk_epoch_inc(xlt_blk_epoch_inc),
      .gtd_blk_epoch_inc(gtd_blk_epoch_inc),
      .cmd_blk_epoch_dec(cmd_blk_epoch_dec),
      .mshr_blk_epoch_dec(mshr_blk_epoch_dec),
      .csr_blk_format(csr_blk_format),
      .csr_blk_format_busy(csr_gc_format_busy),
      .blk_csr_format_done(blk_csr_format_done),
      .rebuild_blk_format(rebuild_blk_format),
      .blk_rebuild_format_done(blk_rebuild_format_done),
      .rebuild_blk_load(rebuild_blk_load),
      .rebuild_blk_busy(rebuild_busy),
      .blk_rebuild_load_done(blk_rebuild_load_done),
      .blk_rebuild_sb_read_valid(blk_rebuild_sb_read_valid),
      .blk_rebuild_sb_read(blk_rebuild_sb_read),
      .rebuild_blk_sb_state(rebuild_blk_sb_state),
      .rebuild_blk_sb_erased(rebuild_blk_sb_erased),
      .csr_blk_bad_table_base(csr_blk_bad_table_base),
      .csr_blk_bad_table_count(csr_blk_bad_table_count),
      .blk_dram_ar_valid(blk_dram_ar_valid),
      .blk_dram_ar_ready(blk_dram_ar_ready),
      .blk_dram_ar(blk_dram_ar),
      .dram_blk_r_valid(dram_blk_r_valid),
      .dram_blk_r(dram_blk_r),
      .blk_dram_aw_valid(blk_dram_aw_valid),
      .blk_dram_aw_ready(blk_dram_aw_ready),
      .blk_dram_aw(blk_dram_aw),
      .blk_dram_w_valid(blk_dram_w_valid),
      .blk_dram_w_ready(blk_dram_w_ready),
      .blk_dram_w(blk_dram_w),
      .dram_blk_b_valid(dram_blk_b_valid),
      .dram_blk_b(dram_blk_b),
      .blk_csr_irq(blk_csr_irq),
      .blk_csr_init_done(blk_csr_init_done)
  );

  mm_sched #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .m_fw_tvalid(m_fw_tvalid),
      .m_fw_tready(m_fw_tready),
      .m_fw_tdata(m_fw_tdata),
      .m_fw_tlast(m_fw_tlast),
      .m_fw_tdest(m_fw_tdest),
      .s_fs_tvalid(s_fs_tvalid),
      .s_fs_tready(s_fs_tready),
      .s_fs_tdata(s_fs_tdata),
      .cmd_sched_read_valid(cmd_sched_read_valid),
      .cmd_sched_read_ready(cmd_sched_read_ready),
      .cmd_sched_read(cmd_sched_read),
      .sched_cmd_read_done_valid(sched_cmd_read_done_valid),
      .sched_cmd_read_done(sched_cmd_read_done),
      .mshr_sched_read_valid(mshr_sched_read_valid),
      .mshr_sched_read_ready(mshr_sched_read_ready),
      .mshr_sched_read(mshr_sched_read),
      .sched_mshr_read_done_valid(sched_mshr_read_done_valid),
      .sched_mshr_read_done(sched_mshr_read_done),
      .gc_sched_read_valid(shared_sched_read_valid),
      .gc_sched_read_ready(shared_sched_read_ready),
      .gc_sched_read(shared_sched_read),
      .sched_gc_read_done_valid(shared_read_done_valid),
      .sched_gc_read_done(shared_read_done),
      .gc_sched_erase_valid(gc_sched_erase_valid),
      .gc_sched_erase_ready(gc_sched_erase_ready),
      .gc_sched_erase(gc_sched_erase),
      .sched_gc_erase_done_valid(sched_gc_erase_done_valid),
      .sched_gc_erase_done(sched_gc_erase_done),
      .alloc_sched_prog_valid(alloc_sched_prog_valid),
      .alloc_sched_prog_ready(alloc_sched_prog_ready),
      .alloc_sched_prog(alloc_sched_prog),
      .sched_alloc_beat_req_valid(sched_alloc_beat_req_valid),
      .sched_alloc_beat_req_ready(sched_alloc_beat_req_ready),
      .sched_alloc_beat_req(sched_alloc_beat_req),
      .alloc_sched_beat_valid(alloc_sched_beat_valid),
      .alloc_sched_beat(alloc_sched_beat),
      .sched_alloc_prog_done_valid(sched_alloc_prog_done_valid),
      .sched_alloc_prog_done(sched_alloc_prog_done),
      .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
      .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
      .sched_blk_pblock_req(sched_blk_pblock_req),
      .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
      .blk_sched_pblock_rsp(blk_sched_pblock_rsp),
      .blk_sched_free_count(blk_sched_free_count),
      .rebuild_sched_table(rebuild_sched_table),
      .sched_csr_stat(sched_csr_stat),
      .sched_csr_irq(sched_csr_irq),
      .sched_csr_init_done(sched_csr_init_done)
  );

  mm_gc #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_gc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(gc_cfg),
      .blk_gc_free_count(blk_sched_free_count),
      .blk_gc_status(blk_gc_status),
      .gc_blk_victim_req_valid(gc_blk_victim_req_valid),
      .gc_blk_victim_req_ready(gc_blk_victim_req_ready),
      .gc_blk_victim_req(gc_blk_victim_req),
      .blk_gc_victim_valid(blk_gc_victim_valid),
      .blk_gc_victim(blk_gc_victim),
      .blk_gc_zero_valid(blk_gc_zero_valid),
      .blk_gc_zero(blk_gc_zero),
      .blk_gc_release_valid(blk_gc_release_valid),
      .gc_blk_release_ready(gc_blk_release_ready),
      .blk_gc_release(blk_gc_release),
      .gc_blk_clear_valid(gc_blk_clear_valid),
      .gc_blk_clear_ready(gc_blk_clear_ready),
      .gc_blk_clear(gc_blk_clear),
      .gc_blk_fence_valid(gc_blk_fence_valid),
      .gc_blk_fence_ready(gc_blk_fence_ready),
      .gc_blk_fence(gc_blk_fence),
      .blk_gc_fence_done_valid(blk_gc_fence_done_valid),
      .blk_gc_fence_done(blk_gc_fence_done),
      .gc_blk_erased_valid(gc_blk_erased_valid),
      .gc_blk_erased_ready(gc_blk_erased_ready),
      .gc_blk_erased(gc_blk_erased),
      .gc_fail_erase_valid(gc_fail_erase_valid),
      .gc_fail_erase(gc_fail_erase),
      .gc_xlt_req_valid(gc_xlt_req_valid),
      .gc_xlt_req_ready(gc_xlt_req_ready),
      .gc_xlt_req(gc_xlt_req),
      .xlt_gc_rsp_valid(xlt_gc_rsp_valid),
      .xlt_gc_rsp(xlt_gc_rsp),
      .gc_gtd_lookup_valid(gc_gtd_lookup_valid),
      .gc_gtd_lookup_ready(gc_gtd_lookup_ready),
      .gc_gtd_lookup(gc_gtd_lookup),
      .gtd_gc_loc_valid(gtd_gc_loc_valid),
      .gtd_gc_loc(gtd_gc_loc),
      .gc_gtd_lost_valid(gc_gtd_lost_valid),
      .gc_gtd_lost_ready(gc_gtd_lost_ready),
      .gc_gtd_lost(gc_gtd_lost),
      .gc_sched_read_valid(gc_sched_read_valid),
      .gc_sched_read_ready(gc_sched_read_ready),
      .gc_sched_read(gc_sched_read),
      .sched_gc_read_done_valid(sched_gc_read_done_valid),
      .sched_gc_read_done(sched_gc_read_done),
      .gc_sched_erase_valid(gc_sched_erase_valid),
      .gc_sched_erase_ready(gc_sched_erase_ready),
      .gc_sched_erase(gc_sched_erase),
      .sched_gc_erase_done_valid(sched_gc_erase_done_valid),
      .sched_gc_erase_done(sched_gc_erase_done),
      .gc_alloc_page_valid(gc_alloc_page_valid),
      .gc_alloc_page_ready(gc_alloc_page_ready),
      .gc_alloc_page(gc_alloc_page),
      .alloc_gc_done_valid(alloc_gc_done_valid),
      .alloc_gc_done(alloc_gc_done),
      .gtd_gc_done_valid(gtd_gc_done_valid),
      .gtd_gc_done(gtd_gc_done),
      .gc_alloc_map_hold(gc_alloc_map_hold),
      .gc_alloc_moving(gc_alloc_moving),
      .gc_dram_ar_valid(gc_dram_ar_valid),
      .gc_dram_ar_ready(gc_dram_ar_ready),
      .gc_dram_ar(gc_dram_ar),
      .dram_gc_r_valid(dram_gc_r_valid),
      .dram_gc_r(dram_gc_r),
      .gc_dram_aw_valid(gc_dram_aw_valid),
      .gc_dram_aw_ready(gc_dram_aw_ready),
      .gc_dram_aw(gc_dram_aw),
      .gc_dram_w_valid(gc_dram_w_valid),
      .gc_dram_w_ready(gc_dram_w_ready),
      .gc_dram_w(gc_dram_w),
      .dram_gc_b_valid(dram_gc_b_valid),
      .dram_gc_b(dram_gc_b),
      .gc_ckpt_event_valid(gc_ckpt_event_valid),
      .gc_ckpt_event_ready(gc_ckpt_event_ready),
      .gc_ckpt_event(gc_ckpt_event),
      .ckpt_gc_event_ack(ckpt_gc_event_ack),
      .gc_ckpt_mark_valid(gc_ckpt_mark_valid),
      .gc_ckpt_mark_ready(gc_ckpt_mark_ready),
      .gc_ckpt_mark(gc_ckpt_mark),
      .ckpt_gc_mark_ack(ckpt_gc_mark_ack),
      .gc_csr_stat(gc_csr_stat),
      .gc_csr_irq(gc_csr_irq),
      .gc_csr_init_done(gc_csr_init_done),
      .csr_gc_format(csr_blk_format),
      .csr_gc_format_busy(csr_gc_format_busy),
      .gc_csr_idle(gc_csr_idle)
  );

  mm_fail #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_fail (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .alloc_fail_prog_valid(alloc_fail_prog_valid),
      .alloc_fail_prog(alloc_fail_prog),
      .fail_alloc_answer_valid(fail_alloc_answer_valid),
      .fail_alloc_answer(fail_alloc_answer),
      .gc_fail_erase_valid(gc_fail_erase_valid),
      .gc_fail_erase(gc_fail_erase),
      .fail_blk_remap_valid(fail_blk_remap_valid),
      .fail_blk_remap_ready(fail_blk_remap_ready),
      .fail_blk_remap(fail_blk_remap),
      .blk_fail_remap_entry_valid(blk_fail_remap_entry_valid),
      .fail_blk_remap_write(fail_blk_remap_write),
      .blk_fail_remap_done_valid(blk_fail_remap_done_valid),
      .blk_fail_remap_done(blk_fail_remap_done),
      .blk_fail_remap_map(blk_fail_remap_map),
      .fail_blk_retire_valid(fail_blk_retire_valid),
      .fail_blk_retire(fail_blk_retire),
      .fail_blk_summary_valid(fail_blk_summary_valid),
      .fail_blk_summary(fail_blk_summary),
      .fail_blk_busy(fail_blk_busy),
      .blk_fail_format_start(blk_fail_format_start),
      .blk_fail_factory_valid(blk_fail_factory_valid),
      .blk_fail_factory(blk_fail_factory),
      .blk_fail_retired_valid(blk_fail_retired_valid),
      .blk_fail_retired(blk_fail_retired),
      .fail_blk_retired_ack(fail_blk_retired_ack),
      .fail_ckpt_event_valid(fail_ckpt_event_valid),
      .fail_ckpt_event_ready(fail_ckpt_event_ready),
      .fail_ckpt_event(fail_ckpt_event),
      .ckpt_fail_event_ack(ckpt_fail_event_ack),
      .fail_csr_stat(fail_csr_stat),
      .fail_csr_irq(fail_csr_irq)
  );

  // JOURNAL AND CHECKPOINTS
  mm_ckpt_writeback u_ckpt_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .ckpt_mshr_writeback(ckpt_mshr_writeback || rebuild_mshr_writeback),
      .mshr_ckpt_writeback_done(mshr_ckpt_writeback_done),
      .ckpt_mshr_flush_valid(ckpt_mshr_flush_valid),
      .ckpt_mshr_flush_ready(ckpt_mshr_flush_ready),
      .mshr_ckpt_flush_done_valid(mshr_ckpt_flush_done_valid)
  );

  mm_ckpt #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_ckpt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .csr_ckpt_format(csr_blk_format),
      .csr_ckpt_format_busy(csr_gc_format_busy),
      .csr_ckpt_reserve(csr_ckpt_reserve),
      .xlt_ckpt_version(xlt_ckpt_version),
      .rebuild_ckpt_head_set(rebuild_ckpt_head_set),
      .rebuild_ckpt_head(rebuild_ckpt_head),
      .rebuild_ckpt_busy(rebuild_busy),
      .cmd_ckpt_event_valid(cmd_ckpt_event_valid),
      .cmd_ckpt_event_ready(cmd_ckpt_event_ready),
      .cmd_ckpt_event(cmd_ckpt_event),
      .ckpt_cmd_event_ack(ckpt_cmd_event_ack),
      .mshr_ckpt_event_valid(mshr_ckpt_event_valid),
      .mshr_ckpt_event_ready(mshr_ckpt_event_ready),
      .mshr_ckpt_event(mshr_ckpt_event),
      .ckpt_mshr_event_ack(ckpt_mshr_event_ack),
      .gc_ckpt_event_valid(gc_ckpt_event_valid),
      .gc_ckpt_event_ready(gc_ckpt_event_ready),
      .gc_ckpt_event(gc_ckpt_event),
      .ckpt_gc_event_ack(ckpt_gc_event_ack),
      .alloc_ckpt_event_valid(alloc_ckpt_event_valid),
      .alloc_ckpt_event_ready(alloc_ckpt_event_ready),
      .alloc_ckpt_event(alloc_ckpt_event),
      .ckpt_alloc_event_ack(ckpt_alloc_event_ack),
      .gc_ckpt_mark_valid(gc_ckpt_mark_valid),
      .gc_ckpt_mark_ready(gc_ckpt_mark_ready),
      .gc_ckpt_mark(gc_ckpt_mark),
      .ckpt_gc_mark_ack(ckpt_gc_mark_ack),
      .gtd_ckpt_event_valid(gtd_ckpt_event_valid),
      .gtd_ckpt_event_ready(gtd_ckpt_event_ready),
      .gtd_ckpt_event(gtd_ckpt_event),
      .ckpt_gtd_event_ack(ckpt_gtd_event_ack),
      .ckpt_gtd_fence(ckpt_gtd_fence),
      .gtd_ckpt_fenced(gtd_ckpt_fenced),
      .blk_ckpt_settled(blk_ckpt_settled),
      .gc_ckpt_erased_valid(gc_blk_erased_valid),
      .blk_ckpt_erased_ready(gc_blk_erased_ready),
      .fail_ckpt_event_valid(fail_ckpt_event_valid),
      .fail_ckpt_event_ready(fail_ckpt_event_ready),
      .fail_ckpt_event(fail_ckpt_event),
      .ckpt_fail_event_ack(ckpt_fail_event_ack),
      .cmd_ckpt_flush_valid(cmd_ckpt_flush_valid),
      .cmd_ckpt_flush_ready(cmd_ckpt_flush_ready),
      .ckpt_cmd_flush_done(ckpt_cmd_flush_done),
      .ckpt_mshr_writeback(ckpt_mshr_writeback),
      .mshr_ckpt_writeback_done(mshr_ckpt_writeback_done),
      .ckpt_mshr_reserve(ckpt_mshr_reserve),
      .ckpt_alloc_open_hold(ckpt_alloc_open_hold),
      .ckpt_enable_hold(ckpt_enable_hold),
      .ckpt_blk_take_valid(ckpt_blk_take_valid),
      .ckpt_blk_take_ready(ckpt_blk_take_ready),
      .blk_ckpt_grant_valid(blk_ckpt_grant_valid),
      .blk_ckpt_grant(blk_ckpt_grant),
      .ckpt_blk_release_valid(ckpt_blk_release_valid),
      .ckpt_blk_release_ready(ckpt_blk_release_ready),
      .ckpt_blk_release(ckpt_blk_release),
      .ckpt_alloc_image_valid(ckpt_alloc_image_valid),
      .ckpt_alloc_image_ready(ckpt_alloc_image_ready),
      .ckpt_alloc_image(ckpt_alloc_image),
      .alloc_ckpt_image_done_valid(alloc_ckpt_image_done_valid),
      .alloc_ckpt_image_failed(alloc_ckpt_image_failed),
      .alloc_ckpt_image_fail_busy(alloc_ckpt_image_fail_busy),
      .alloc_ckpt_image_no_spare(alloc_ckpt_image_no_spare),
      .ckpt_dram_ar_valid(ckpt_dram_ar_valid),
      .ckpt_dram_ar_ready(ckpt_dram_ar_ready),
      .ckpt_dram_ar(ckpt_dram_ar),
      .dram_ckpt_r_valid(dram_ckpt_r_valid),
      .dram_ckpt_r(dram_ckpt_r),
      .ckpt_dram_aw_valid(ckpt_dram_aw_valid),
      .ckpt_dram_aw_ready(ckpt_dram_aw_ready),
      .ckpt_dram_aw(ckpt_dram_aw),
      .ckpt_dram_w_valid(ckpt_dram_w_valid),
      .ckpt_dram_w_ready(ckpt_dram_w_ready),
      .ckpt_dram_w(ckpt_dram_w),
      .dram_ckpt_b_valid(dram_ckpt_b_valid),
      .dram_ckpt_b(dram_ckpt_b),
      .ckpt_csr_stat(ckpt_csr_stat),
      .ckpt_csr_fill(ckpt_csr_fill),
      .ckpt_csr_busy(),
      .ckpt_csr_settled(ckpt_csr_settled),
      .ckpt_csr_clearing(ckpt_csr_clearing)
  );

  // REBUILD
  mm_rebuild #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .CACHE_SLOTS    (CACHE_SLOTS)
  ) u_rebuild (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .rebuild_base(csr_rebuild_base),
      .csr_rebuild_start(csr_rebuild_start),
      .rebuild_csr_busy(rebuild_csr_busy),
      .rebuild_csr_done(rebuild_csr_done),
      .rebuild_csr_result(rebuild_csr_result),
      .rebuild_busy(rebuild_busy),
      .rebuild_ckpt_lent(rebuild_ckpt_lent),
      .rebuild_mshr_hold(rebuild_mshr_hold),
      .rebuild_mshr_writeback(rebuild_mshr_writeback),
      .mshr_rebuild_writeback_done(mshr_ckpt_writeback_done),
      .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
      .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
      .rebuild_dram_ar(rebuild_dram_ar),
      .dram_rebuild_r_valid(dram_rebuild_r_valid),
      .dram_rebuild_r(dram_rebuild_r),
      .rebuild_dram_aw_valid(rebuild_dram_aw_valid),
      .rebuild_dram_aw_ready(rebuild_dram_aw_ready),
      .rebuild_dram_aw(rebuild_dram_aw),
      .rebuild_dram_w_valid(rebuild_dram_w_valid),
      .rebuild_dram_w_ready(rebuild_dram_w_ready),
      .rebuild_dram_w(rebuild_dram_w),
      .dram_rebuild_b_valid(dram_rebuild_b_valid),
      .dram_rebuild_b(rebuild_b),
      .rebuild_sched_read_valid(rebuild_sched_read_valid),
      .rebuild_sched_read_ready(rebuild_sched_read_ready),
      .rebuild_sched_read(rebuild_sched_read),
      .sched_rebuild_read_done_valid(sched_rebuild_read_done_valid),
      .sched_rebuild_read_done(shared_read_done),
      .rebuild_xlt_req_valid(rebuild_xlt_req_valid),
      .rebuild_xlt_req_ready(rebuild_xlt_req_ready),
      .rebuild_xlt_req(rebuild_xlt_req),
      .xlt_rebuild_rsp_valid(xlt_rebuild_rsp_valid),
      .xlt_rebuild_rsp(shared_xlt_rsp),
      .rebuild_gtd_format(rebuild_gtd_format),
      .gtd_rebuild_format_done(gtd_rebuild_format_done),
      .rebuild_blk_format(rebuild_blk_format),
      .blk_rebuild_format_done(blk_rebuild_format_done),
      .blk_rebuild_sb_read_valid(blk_rebuild_sb_read_valid),
      .blk_rebuild_sb_read(blk_rebuild_sb_read),
      .rebuild_blk_sb_state(rebuild_blk_sb_state),
      .rebuild_blk_sb_erased(rebuild_blk_sb_erased),
      .rebuild_blk_load(rebuild_blk_load),
      .blk_rebuild_load_done(blk_rebuild_load_done),
      .rebuild_ckpt_head_set(rebuild_ckpt_head_set),
      .rebuild_ckpt_head(rebuild_ckpt_head),
      .rebuild_xlt_version_set(rebuild_xlt_version_set),
      .rebuild_xlt_version(rebuild_xlt_version),
      .rebuild_xlt_wb_versions(rebuild_xlt_wb_versions),
      .rebuild_sched_table(rebuild_sched_table)
  );

  // PATHS LENT TO THE REBUILD
  // The reads of DRAM client 6, the GC read path and the GC lookup path serve the rebuild while
  // it is busy. The writes of client 6 serve it until the hand-over, and those of the GC client
  // after it. mm_ckpt reads only while a checkpoint runs, and mm_gc asks for nothing while
  // CTRL.enable is clear.
  assign rebuild_gc_lent = rebuild_busy && !rebuild_ckpt_lent;

  assign client6_ar_valid = rebuild_busy ? rebuild_dram_ar_valid : ckpt_dram_ar_valid;
  assign client6_ar = rebuild_busy ? rebuild_dram_ar : ckpt_dram_ar;
  assign rebuild_dram_ar_ready = rebuild_busy && client6_ar_ready;
  assign ckpt_dram_ar_ready = !rebuild_busy && client6_ar_ready;
  assign dram_rebuild_r_valid = rebuild_busy && client6_r_valid;
  assign dram_rebuild_r = client6_r;
  assign dram_ckpt_r_valid = !rebuild_busy && client6_r_valid;
  assign dram_ckpt_r = client6_r;

  assign client6_aw_valid = rebuild_ckpt_lent ? rebuild_dram_aw_valid : ckpt_dram_aw_valid;
  assign client6_aw = rebuild_ckpt_lent ? rebuild_dram_aw : ckpt_dram_aw;
  assign client6_w_valid = rebuild_ckpt_lent ? rebuild_dram_w_valid : ckpt_dram_w_valid;
  assign client6_w = rebuild_ckpt_lent ? rebuild_dram_w : ckpt_dram_w;
  assign ckpt_dram_aw_ready = !rebuild_ckpt_lent && client6_aw_ready;
  assign ckpt_dram_w_ready = !rebuild_ckpt_lent && client6_w_ready;
  assign dram_ckpt_b_valid = !rebuild_ckpt_lent && client6_b_valid;
  assign dram_ckpt_b = client6_b;

  assign client5_aw_valid = rebuild_gc_lent ? rebuild_dram_aw_valid : gc_dram_aw_valid;
  assign client5_aw = rebuild_gc_lent ? rebuild_dram_aw : gc_dram_aw;
  assign client5_w_valid = rebuild_gc_lent ? rebuild_dram_w_valid : gc_dram_w_valid;
  assign client5_w = rebuild_gc_lent ? rebuild_dram_w : gc_dram_w;
  assign gc_dram_aw_ready = !rebuild_gc_lent && client5_aw_ready;
  assign gc_dram_w_ready = !rebuild_gc_lent && client5_w_ready;
  assign dram_gc_b_valid = !rebuild_gc_lent && client5_b_valid;
  assign dram_gc_b = client5_b;

  assign rebuild_dram_aw_ready = rebuild_ckpt_lent ? client6_aw_ready :
      (rebuild_gc_lent && client5_aw_ready);
  assign rebuild_dram_w_ready = rebuild_ckpt_lent ? client6_w_ready :
      (rebuild_gc_lent && client5_w_ready);
  assign dram_rebuild_b_valid = rebuild_ckpt_lent ? client6_b_valid :
      (rebuild_gc_lent && client5_b_valid);
  assign rebuild_b = rebuild_ckpt_lent ? client6_b : client5_b;

  // Write-backs are held from the start of a rebuild until mm_blk has loaded
  assign mshr_reserve_hold = ckpt_mshr_reserve || rebuild_mshr_hold;

  // LOST MAP PAGES OF A REBUILD
  // mm_gc swaps no directory entry while the rebuild is busy, so mm_mshr takes its port then. The
  // valid-count change of a swap made before the load of mm_blk is dropped, because the recount
  // reads the directory after its lookups and already leaves the lost copy out.
  assign lost_gtd_valid = rebuild_busy ? mshr_gtd_lost_valid : gc_gtd_lost_valid;
  assign lost_gtd = rebuild_busy ? mshr_gtd_lost : gc_gtd_lost;
  assign gc_gtd_lost_ready = !rebuild_busy && lost_gtd_ready;
  assign mshr_gtd_lost_ready = rebuild_busy && lost_gtd_ready;
  assign gtd_gc_done_valid = !rebuild_busy && gtd_lost_done_valid;
  assign gtd_mshr_lost_done_valid = rebuild_busy && gtd_lost_done_valid;
  assign gtd_blk_delta_kept = gtd_blk_delta_valid && !rebuild_mshr_hold;

  // During a rebuild only a miss that finds no clean way starts a write-back. No checkpoint can
  // free the journal before CTRL.enable is set, so the dirty-way threshold is raised out of reach
  // to keep the write-backs and their records to what the cache size forces.
  always_comb begin
    xlt_cfg = cfg;
    if (rebuild_busy) begin
      xlt_cfg.dirty_ways = '1;
    end
  end

  // HOLD AFTER A REBUILD
  // Until the first checkpoint after CTRL.enable has written back its map pages, no command and no
  // GC victim may dirty a page that the checkpoint would then owe (see mm_ckpt).
  assign cmd_all_ready = csr_all_ready && !ckpt_enable_hold;

  always_comb begin
    gc_cfg = cfg;
    if (ckpt_enable_hold) begin
      gc_cfg.enable = 1'b0;
    end
  end

  assign shared_sched_read_valid = rebuild_busy ? rebuild_sched_read_valid : gc_sched_read_valid;
  assign shared_sched_read = rebuild_busy ? rebuild_sched_read : gc_sched_read;
  assign rebuild_sched_read_ready = rebuild_busy && shared_sched_read_ready;
  assign gc_sched_read_ready = !rebuild_busy && shared_sched_read_ready;
  assign sched_rebuild_read_done_valid = rebuild_busy && shared_read_done_valid;
  assign sched_gc_read_done_valid = !rebuild_busy && shared_read_done_valid;
  assign sched_gc_read_done = shared_read_done;

  assign shared_xlt_req_valid = rebuild_busy ? rebuild_xlt_req_valid : gc_xlt_req_valid;
  assign shared_xlt_req = rebuild_busy ? rebuild_xlt_req : gc_xlt_req;
  assign rebuild_xlt_req_ready = rebuild_busy && shared_xlt_req_ready;
  assign gc_xlt_req_ready = !rebuild_busy && shared_xlt_req_ready;
  assign xlt_rebuild_rsp_valid = rebuild_busy && shared_xlt_rsp_valid;
  assign xlt_gc_rsp_valid = !rebuild_busy && shared_xlt_rsp_valid;
  assign xlt_gc_rsp = shared_xlt_rsp;

  mm_csr #(
      .CACHE_SLOTS(CACHE_SLOTS)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .xlt_dram_ar_valid(xlt_dram_ar_valid),
      .xlt_dram_ar_ready(xlt_dram_ar_ready),
      .xlt_dram_ar(xlt_dram_ar),
      .dram_xlt_r_valid(dram_xlt_r_valid),
      .dram_xlt_r(dram_xlt_r),
      .xlt_dram_aw_valid(xlt_dram_aw_valid),
      .xlt_dram_aw_ready(xlt_dram_aw_ready),
      .xlt_dram_aw(xlt_dram_aw),
      .xlt_dram_w_valid(xlt_dram_w_valid),
      .xlt_dram_w_ready(xlt_dram_w_ready),
      .xlt_dram_w(xlt_dram_w),
      .dram_xlt_b_valid(dram_xlt_b_valid),
      .dram_xlt_b(dram_xlt_b),
      .mshr_dram_ar_valid(mshr_dram_ar_valid),
      .mshr_dram_ar_ready(mshr_dram_ar_ready),
      .mshr_dram_ar(mshr_dram_ar),
      .dram_mshr_r_valid(dram_mshr_r_valid),
      .dram_mshr_r(dram_mshr_r),
      .mshr_dram_aw_valid(mshr_dram_aw_valid),
      .mshr_dram_aw_ready(mshr_dram_aw_ready),
      .mshr_dram_aw(mshr_dram_aw),
      .mshr_dram_w_valid(mshr_dram_w_valid),
      .mshr_dram_w_ready(mshr_dram_w_ready),
      .mshr_dram_w(mshr_dram_w),
      .dram_mshr_b_valid(dram_mshr_b_valid),
      .dram_mshr_b(dram_mshr_b),
      .gtd_dram_ar_valid(gtd_dram_ar_valid),
      .gtd_dram_ar_ready(gtd_dram_ar_ready),
      .gtd_dram_ar(gtd_dram_ar),
      .dram_gtd_r_valid(dram_gtd_r_valid),
      .dram_gtd_r(dram_gtd_r),
      .gtd_dram_aw_valid(gtd_dram_aw_valid),
      .gtd_dram_aw_ready(gtd_dram_aw_ready),
      .gtd_dram_aw(gtd_dram_aw),
      .gtd_dram_w_valid(gtd_dram_w_valid),
      .gtd_dram_w_ready(gtd_dram_w_ready),
      .gtd_dram_w(gtd_dram_w),
      .dram_gtd_b_valid(dram_gtd_b_valid),
      .dram_gtd_b(dram_gtd_b),
      .blk_dram_ar_valid(blk_dram_ar_valid),
      .blk_dram_ar_ready(blk_dram_ar_ready),
      .blk_dram_ar(blk_dram_ar),
      .dram_blk_r_valid(dram_blk_r_valid),
      .dram_blk_r(dram_blk_r),
      .blk_dram_aw_valid(blk_dram_aw_valid),
      .blk_dram_aw_ready(blk_dram_aw_ready),
      .blk_dram_aw(blk_dram_aw),
      .blk_dram_w_valid(blk_dram_w_valid),
      .blk_dram_w_ready(blk_dram_w_ready),
      .blk_dram_w(blk_dram_w),
      .dram_blk_b_valid(dram_blk_b_valid),
      .dram_blk_b(dram_blk_b),
      .alloc_dram_ar_valid(alloc_dram_ar_valid),
      .alloc_dram_ar_ready(alloc_dram_ar_ready),
      .alloc_dram_ar(alloc_dram_ar),
      .dram_alloc_r_valid(dram_alloc_r_valid),
      .dram_alloc_r(dram_alloc_r),
      .alloc_dram_aw_valid(alloc_dram_aw_valid),
      .alloc_dram_aw_ready(alloc_dram_aw_ready),
      .alloc_dram_aw(alloc_dram_aw),
      .alloc_dram_w_valid(alloc_dram_w_valid),
      .alloc_dram_w_ready(alloc_dram_w_ready),
      .alloc_dram_w(alloc_dram_w),
      .dram_alloc_b_valid(dram_alloc_b_valid),
      .dram_alloc_b(dram_alloc_b),
      .gc_dram_ar_valid(gc_dram_ar_valid),
      .gc_dram_ar_ready(gc_dram_ar_ready),
      .gc_dram_ar(gc_dram_ar),
      .dram_gc_r_valid(dram_gc_r_valid),
      .dram_gc_r(dram_gc_r),
      .gc_dram_aw_valid(client5_aw_valid),
      .gc_dram_aw_ready(client5_aw_ready),
      .gc_dram_aw(client5_aw),
      .gc_dram_w_valid(client5_w_valid),
      .gc_dram_w_ready(client5_w_ready),
      .gc_dram_w(client5_w),
      .dram_gc_b_valid(client5_b_valid),
      .dram_gc_b(client5_b),
      .ckpt_dram_ar_valid(client6_ar_valid),
      .ckpt_dram_ar_ready(client6_ar_ready),
      .ckpt_dram_ar(client6_ar),
      .dram_ckpt_r_valid(client6_r_valid),
      .dram_ckpt_r(client6_r),
      .ckpt_dram_aw_valid(client6_aw_valid),
      .ckpt_dram_aw_ready(client6_aw_ready),
      .ckpt_dram_aw(client6_aw),
      .ckpt_dram_w_valid(client6_w_valid),
      .ckpt_dram_w_ready(client6_w_ready),
      .ckpt_dram_w(client6_w),
      .dram_ckpt_b_valid(client6_b_valid),
      .dram_ckpt_b(client6_b),
      .cfg(cfg),
      .csr_all_ready(csr_all_ready),
      .csr_gtd_format(csr_gtd_format),
      .gtd_csr_format_done(gtd_csr_format_done),
      .csr_blk_format(csr_blk_format),
      .blk_csr_format_done(blk_csr_format_done),
      .csr_gc_format_busy(csr_gc_format_busy),
      .gc_csr_idle(gc_csr_idle),
      .ckpt_csr_settled(ckpt_csr_settled),
      .alloc_csr_settled(alloc_csr_settled),
      .csr_blk_bad_table_base(csr_blk_bad_table_base),
      .csr_blk_bad_table_count(csr_blk_bad_table_count),
      .csr_rebuild_start(csr_rebuild_start),
      .csr_rebuild_base(csr_rebuild_base),
      .rebuild_csr_busy(rebuild_csr_busy),
      .rebuild_csr_done(rebuild_csr_done),
      .rebuild_csr_result(rebuild_csr_result),
      .cmd_csr_stat(cmd_csr_stat),
      .xlt_csr_stat(xlt_csr_stat),
      .mshr_csr_stat(mshr_csr_stat),
      .alloc_csr_stat(alloc_csr_stat),
      .sched_csr_stat(sched_csr_stat),
      .gc_csr_stat(gc_csr_stat),
      .ckpt_csr_stat(ckpt_csr_stat),
      .ckpt_csr_fill(ckpt_csr_fill),
      .ckpt_csr_clearing(ckpt_csr_clearing),
      .xlt_csr_clearing(xlt_csr_clearing),
      .csr_ckpt_reserve(csr_ckpt_reserve),
      .cmd_csr_irq(cmd_csr_irq),
      .mshr_csr_irq(mshr_csr_irq),
      .blk_csr_irq(blk_csr_irq),
      .sched_csr_irq(sched_csr_irq),
      .gc_csr_irq(gc_csr_irq),
      .fail_csr_stat(fail_csr_stat),
      .fail_csr_irq(fail_csr_irq),
      .cmd_csr_init_done(cmd_csr_init_done),
      .xlt_csr_init_done(xlt_csr_init_done),
      .mshr_csr_init_done(mshr_csr_init_done),
      .gtd_csr_init_done(gtd_csr_init_done),
      .blk_csr_init_done(blk_csr_init_done),
      .alloc_csr_init_done(alloc_csr_init_done),
      .sched_csr_init_done(sched_csr_init_done),
      .gc_csr_init_done(gc_csr_init_done),
      .blk_csr_free_count(blk_sched_free_count)
  );

endmodule
