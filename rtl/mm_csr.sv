// DRAM port arbiter and register block of the translation layer.
module mm_csr
  import mm_pkg::*;
#(
    parameter int unsigned CACHE_SLOTS = MM_CACHE_SLOTS
) (
    input logic clk,
    input logic rst_n,

    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic irq,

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

    input  logic    xlt_dram_ar_valid,
    output logic    xlt_dram_ar_ready,
    input  dram_a_t xlt_dram_ar,
    output logic    dram_xlt_r_valid,
    output dram_r_t dram_xlt_r,
    input  logic    xlt_dram_aw_valid,
    output logic    xlt_dram_aw_ready,
    input  dram_a_t xlt_dram_aw,
    input  logic    xlt_dram_w_valid,
    output logic    xlt_dram_w_ready,
    input  dram_w_t xlt_dram_w,
    output logic    dram_xlt_b_valid,
    output dram_b_t dram_xlt_b,

    input  logic    mshr_dram_ar_valid,
    output logic    mshr_dram_ar_ready,
    input  dram_a_t mshr_dram_ar,
    output logic    dram_mshr_r_valid,
    output dram_r_t dram_mshr_r,
    input  logic    mshr_dram_aw_valid,
    output logic    mshr_dram_aw_ready,
    input  dram_a_t mshr_dram_aw,
    input  logic    mshr_dram_w_valid,
    output logic    mshr_dram_w_ready,
    input  dram_w_t mshr_dram_w,
    output logic    dram_mshr_b_valid,
    output dram_b_t dram_mshr_b,

    input  logic    gtd_dram_ar_valid,
    output logic    gtd_dram_ar_ready,
    input  dram_a_t gtd_dram_ar,
    output logic    dram_gtd_r_valid,
    output dram_r_t dram_gtd_r,
    input  logic    gtd_dram_aw_valid,
    output logic    gtd_dram_aw_ready,
    input  dram_a_t gtd_dram_aw,
    input  logic    gtd_dram_w_valid,
    output logic    gtd_dram_w_ready,
    input  dram_w_t gtd_dram_w,
    output logic    dram_gtd_b_valid,
    output dram_b_t dram_gtd_b,

    input  logic    blk_dram_ar_valid,
    output logic    blk_dram_ar_ready,
    input  dram_a_t blk_dram_ar,
    output logic    dram_blk_r_valid,
    output dram_r_t dram_blk_r,
    input  logic    blk_dram_aw_valid,
    output logic    blk_dram_aw_ready,
    input  dram_a_t blk_dram_aw,
    input  logic    blk_dram_w_valid,
    output logic    blk_dram_w_ready,
    input  dram_w_t blk_dram_w,
    output logic    dram_blk_b_valid,
    output dram_b_t dram_blk_b,

    input  logic    alloc_dram_ar_valid,
    output logic    alloc_dram_ar_ready,
    input  dram_a_t alloc_dram_ar,
    output logic    dram_alloc_r_valid,
    output dram_r_t dram_alloc_r,
    input  logic    alloc_dram_aw_valid,
    output logic    alloc_dram_aw_ready,
    input  dram_a_t alloc_dram_aw,
    input  logic    alloc_dram_w_valid,
    output logic    alloc_dram_w_ready,
    input  dram_w_t alloc_dram_w,
    output logic    dram_alloc_b_valid,
    output dram_b_t dram_alloc_b,

    input  logic    gc_dram_ar_valid,
    output logic    gc_dram_ar_ready,
    input  dram_a_t gc_dram_ar,
    output logic    dram_gc_r_valid,
    output dram_r_t dram_gc_r,
    input  logic    gc_dram_aw_valid,
    output logic    gc_dram_aw_ready,
    input  dram_a_t gc_dram_aw,
    input  logic    gc_dram_w_valid,
    output logic    gc_dram_w_ready,
    input  dram_w_t gc_dram_w,
    output logic    dram_gc_b_valid,
    output dram_b_t dram_gc_b,

    input  logic    ckpt_dram_ar_valid,
    output logic    ckpt_dram_ar_ready,
    input  dram_a_t ckpt_dram_ar,
    output logic    dram_ckpt_r_valid,
    output dram_r_t dram_ckpt_r,
    input  logic    ckpt_dram_aw_valid,
    output logic    ckpt_dram_aw_ready,
    input  dram_a_t ckpt_dram_aw,
    input  logic    ckpt_dram_w_valid,
    output logic    ckpt_dram_w_ready,
    input  dram_w_t ckpt_dram_w,
    output logic    dram_ckpt_b_valid,
    output dram_b_t dram_ckpt_b,

    output cfg_t cfg,
    output logic csr_all_ready,

    output logic csr_gtd_format,
    input logic gtd_csr_format_done,
    output logic csr_blk_format,
    input logic blk_csr_format_done,
    output logic csr_gc_format_busy,
    input logic gc_csr_idle,
    input logic ckpt_csr_settled,
    input logic alloc_csr_settled,
    output dram_addr_t csr_blk_bad_table_base,
    output bad_count_t csr_blk_bad_table_count,

    output logic csr_rebuild_start,
    output dram_addr_t csr_rebuild_base,
    input logic rebuild_csr_busy,
    input logic rebuild_csr_done,
    input rebuild_result_t rebuild_csr_result,

    input stat_t cmd_csr_stat,
    input stat_t xlt_csr_stat,
    input stat_t mshr_csr_stat,
    input stat_t alloc_csr_stat,
    input stat_t sched_csr_stat,
    input gc_stat_t gc_csr_stat,
    input ckpt_stat_t ckpt_csr_stat,
    input journal_seq_t ckpt_csr_fill,
    input logic ckpt_csr_clearing,
    input logic xlt_csr_clearing,
    output journal_seq_t csr_ckpt_reserve,

    input irq_event_t cmd_csr_irq,
    input irq_event_t mshr_csr_irq,
    input irq_event_t blk_csr_irq,
    input irq_event_t sched_csr_irq,
    input irq_event_t gc_csr_irq,
    input fail_stat_t fail_csr_stat,
    input logic fail_csr_irq,

    input logic cmd_csr_init_done,
    input logic xlt_csr_init_done,
    input logic mshr_csr_init_done,
    input logic gtd_csr_init_done,
    input logic blk_csr_init_done,
    input logic alloc_csr_init_done,
    input logic sched_csr_init_done,
    input logic gc_csr_init_done,

    input logic [MM_SB_W:0] blk_csr_free_count
);

  localparam int unsigned CLIENTS = MM_DRAM_CLIENTS;

  logic    [CLIENTS-1:0] ar_valid;
  logic    [CLIENTS-1:0] ar_ready;
  dram_a_t [CLIENTS-1:0] ar;
  logic    [CLIENTS-1:0] r_valid;
  dram_r_t               r;
  logic    [CLIENTS-1:0] aw_valid;
  logic    [CLIENTS-1:0] aw_ready;
  dram_a_t [CLIENTS-1:0] aw;
  logic    [CLIENTS-1:0] w_valid;
  logic    [CLIENTS-1:0] w_ready;
  dram_w_t [CLIENTS-1:0] w;
  logic    [CLIENTS-1:0] b_valid;
  dram_b_t               b;
  logic                  dram_response_error;

  // CLIENT PORTS
  assign ar_valid[MM_CLIENT_XLT] = xlt_dram_ar_valid;
  assign xlt_dram_ar_ready = ar_ready[MM_CLIENT_XLT];
  assign ar[MM_CLIENT_XLT] = xlt_dram_ar;
  assign dram_xlt_r_valid = r_valid[MM_CLIENT_XLT];
  assign dram_xlt_r = r;
  assign aw_valid[MM_CLIENT_XLT] = xlt_dram_aw_valid;
  assign xlt_dram_aw_ready = aw_ready[MM_CLIENT_XLT];
  assign aw[MM_CLIENT_XLT] = xlt_dram_aw;
  assign w_valid[MM_CLIENT_XLT] = xlt_dram_w_valid;
  assign xlt_dram_w_ready = w_ready[MM_CLIENT_XLT];
  assign w[MM_CLIENT_XLT] = xlt_dram_w;
  assign dram_xlt_b_valid = b_valid[MM_CLIENT_XLT];
  assign dram_xlt_b = b;

  assign ar_valid[MM_CLIENT_MSHR] = mshr_dram_ar_valid;
  assign mshr_dram_ar_ready = ar_ready[MM_CLIENT_MSHR];
  assign ar[MM_CLIENT_MSHR] = mshr_dram_ar;
  assign dram_mshr_r_valid = r_valid[MM_CLIENT_MSHR];
  assign dram_mshr_r = r;
  assign aw_valid[MM_CLIENT_MSHR] = mshr_dram_aw_valid;
  assign mshr_dram_aw_ready = aw_ready[MM_CLIENT_MSHR];
  assign aw[MM_CLIENT_MSHR] = mshr_dram_aw;
  assign w_valid[MM_CLIENT_MSHR] = mshr_dram_w_valid;
  assign mshr_dram_w_ready = w_ready[MM_CLIENT_MSHR];
  assign w[MM_CLIENT_MSHR] = mshr_dram_w;
  assign dram_mshr_b_valid = b_valid[MM_CLIENT_MSHR];
  assign dram_mshr_b = b;

  assign ar_valid[MM_CLIENT_GTD] = gtd_dram_ar_valid;
  assign gtd_dram_ar_ready = ar_ready[MM_CLIENT_GTD];
  assign ar[MM_CLIENT_GTD] = gtd_dram_ar;
  assign dram_gtd_r_valid = r_valid[MM_CLIENT_GTD];
  assign dram_gtd_r = r;
  assign aw_valid[MM_CLIENT_GTD] = gtd_dram_aw_valid;
  assign gtd_dram_aw_ready = aw_ready[MM_CLIENT_GTD];
  assign aw[MM_CLIENT_GTD] = gtd_dram_aw;
  assign w_valid[MM_CLIENT_GTD] = gtd_dram_w_valid;
  assign gtd_dram_w_ready = w_ready[MM_CLIENT_GTD];
  assign w[MM_CLIENT_GTD] = gtd_dram_w;
  assign dram_gtd_b_valid = b_valid[MM_CLIENT_GTD];
  assign dram_gtd_b = b;

  assign ar_valid[MM_CLIENT_BLK] = blk_dram_ar_valid;
  assign blk_dram_ar_ready = ar_ready[MM_CLIENT_BLK];
  assign ar[MM_CLIENT_BLK] = blk_dram_ar;
  assign dram_blk_r_valid = r_valid[MM_CLIENT_BLK];
  assign dram_blk_r = r;
  assign aw_valid[MM_CLIENT_BLK] = blk_dram_aw_valid;
  assign blk_dram_aw_ready = aw_ready[MM_CLIENT_BLK];
  assign aw[MM_CLIENT_BLK] = blk_dram_aw;
  assign w_valid[MM_CLIENT_BLK] = blk_dram_w_valid;
  assign blk_dram_w_ready = w_ready[MM_CLIENT_BLK];
  assign w[MM_CLIENT_BLK] = blk_dram_w;
  assign dram_blk_b_valid = b_valid[MM_CLIENT_BLK];
  assign dram_blk_b = b;

  assign ar_valid[MM_CLIENT_ALLOC] = alloc_dram_ar_valid;
  assign alloc_dram_ar_ready = ar_ready[MM_CLIENT_ALLOC];
  assign ar[MM_CLIENT_ALLOC] = alloc_dram_ar;
  assign dram_alloc_r_valid = r_valid[MM_CLIENT_ALLOC];
  assign dram_alloc_r = r;
  assign aw_valid[MM_CLIENT_ALLOC] = alloc_dram_aw_valid;
  assign alloc_dram_aw_ready = aw_ready[MM_CLIENT_ALLOC];
  assign aw[MM_CLIENT_ALLOC] = alloc_dram_aw;
  assign w_valid[MM_CLIENT_ALLOC] = alloc_dram_w_valid;
  assign alloc_dram_w_ready = w_ready[MM_CLIENT_ALLOC];
  assign w[MM_CLIENT_ALLOC] = alloc_dram_w;
  assign dram_alloc_b_valid = b_valid[MM_CLIENT_ALLOC];
  assign dram_alloc_b = b;

  assign ar_valid[MM_CLIENT_GC] = gc_dram_ar_valid;
  assign gc_dram_ar_ready = ar_ready[MM_CLIENT_GC];
  assign ar[MM_CLIENT_GC] = gc_dram_ar;
  assign dram_gc_r_valid = r_valid[MM_CLIENT_GC];
  assign dram_gc_r = r;
  assign aw_valid[MM_CLIENT_GC] = gc_dram_aw_valid;
  assign gc_dram_aw_ready = aw_ready[MM_CLIENT_GC];
  assign aw[MM_CLIENT_GC] = gc_dram_aw;
  assign w_valid[MM_CLIENT_GC] = gc_dram_w_valid;
  assign gc_dram_w_ready = w_ready[MM_CLIENT_GC];
  assign w[MM_CLIENT_GC] = gc_dram_w;
  assign dram_gc_b_valid = b_valid[MM_CLIENT_GC];
  assign dram_gc_b = b;

  assign ar_valid[MM_CLIENT_CKPT] = ckpt_dram_ar_valid;
  assign ckpt_dram_ar_ready = ar_ready[MM_CLIENT_CKPT];
  assign ar[MM_CLIENT_CKPT] = ckpt_dram_ar;
  assign dram_ckpt_r_valid = r_valid[MM_CLIENT_CKPT];
  assign dram_ckpt_r = r;
  assign aw_valid[MM_CLIENT_CKPT] = ckpt_dram_aw_valid;
  assign ckpt_dram_aw_ready = aw_ready[MM_CLIENT_CKPT];
  assign aw[MM_CLIENT_CKPT] = ckpt_dram_aw;
  assign w_valid[MM_CLIENT_CKPT] = ckpt_dram_w_valid;
  assign ckpt_dram_w_ready = w_ready[MM_CLIENT_CKPT];
  assign w[MM_CLIENT_CKPT] = ckpt_dram_w;
  assign dram_ckpt_b_valid = b_valid[MM_CLIENT_CKPT];
  assign dram_ckpt_b = b;

  // DRAM ARBITER
  mm_csr_dram #(
      .CLIENTS(CLIENTS)
  ) u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar(ar),
      .r_valid(r_valid),
      .r(r),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw(aw),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w(w),
      .b_valid(b_valid),
      .b(b),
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
      .response_error(dram_response_error)
  );

  // REGISTERS
  mm_csr_regs #(
      .CACHE_SLOTS(CACHE_SLOTS)
  ) u_regs (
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
      .dram_csr_error(dram_response_error),
      .init_done({
        gc_csr_init_done,
        sched_csr_init_done,
        alloc_csr_init_done,
        blk_csr_init_done,
        gtd_csr_init_done,
        mshr_csr_init_done,
        xlt_csr_init_done,
        cmd_csr_init_done
      }),
      .blk_csr_free_count(blk_csr_free_count)
  );

endmodule
