// Top-level testbench of mm_top with the front-end, DRAM and flash models.
module tb_top
  import mm_pkg::*;
  import tb_top_pkg::*;
  import tb_top_gc_model_pkg::*;
  import tb_top_journal_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned PLANES = 4,
    parameter int unsigned PAGES_PER_BLOCK = 64,
    parameter int unsigned SUPERBLOCKS = 2048,
    parameter int unsigned CACHE_SLOTS = 1024,
    parameter int unsigned LOGICAL_PAGES = 14232780
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam longint unsigned MAP_PAGES = (longint'(LOGICAL_PAGES) + 4095) / 4096;
  localparam longint unsigned BLOCKS = longint'(SUPERBLOCKS) * DIES * PLANES;

  // DRAM REGIONS
  localparam longint unsigned CACHE_BASE = 64'h00_4000_0000;
  localparam longint unsigned DIR_BASE = 64'h00_8000_0000;
  localparam longint unsigned BLK_BASE = 64'h00_9000_0000;
  localparam longint unsigned SUMMARY_BASE = 64'h00_A000_0000;
  localparam longint unsigned GC_BASE = 64'h00_B000_0000;
  localparam longint unsigned JOURNAL_BASE = 64'h00_B800_0000;
  localparam longint unsigned WB_BASE = 64'h00_C000_0000;
  localparam longint unsigned READ_BASE = 64'h01_0000_0000;
  localparam longint unsigned BAD_TABLE_BASE = 64'h00_D000_0000;

  // REGISTERS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_UNC_LPN = 12'h014;
  localparam logic [11:0] REG_FREE_COUNT = 12'h018;
  localparam logic [11:0] REG_BAD_TABLE_BASE = 12'h080;
  localparam logic [11:0] REG_BAD_TABLE_COUNT = 12'h08C;
  localparam logic [11:0] REG_SPARE_LIMIT = 12'h088;
  localparam logic [11:0] REG_JOURNAL_SIZE = 12'h090;
  localparam logic [11:0] REG_JOURNAL_HIGH = 12'h094;
  localparam logic [11:0] REG_CKPT_CLOSES = 12'h098;
  localparam logic [11:0] REG_CACHE_BASE = 12'h020;
  localparam logic [11:0] REG_DIR_BASE = 12'h028;
  localparam logic [11:0] REG_BLK_BASE = 12'h030;
  localparam logic [11:0] REG_SUMMARY_BASE = 12'h038;
  localparam logic [11:0] REG_GC_BASE = 12'h040;
  localparam logic [11:0] REG_JOURNAL_BASE = 12'h048;
  localparam logic [11:0] REG_WB_BASE = 12'h050;
  localparam logic [11:0] REG_WB_SLOTS = 12'h058;
  localparam logic [11:0] REG_COLD_PAGES = 12'h05C;
  localparam logic [11:0] REG_PAD_TIMEOUT = 12'h060;
  localparam logic [11:0] REG_DIRTY_WAYS = 12'h064;
  localparam logic [11:0] REG_FREE_LOW = 12'h068;
  localparam logic [11:0] REG_FREE_CRITICAL = 12'h06C;
  localparam logic [11:0] REG_DIE_CAP = 12'h070;
  localparam logic [11:0] REG_WEAR_THRESHOLD = 12'h074;
  localparam logic [11:0] REG_CACHE_LIMIT = 12'h078;
  localparam logic [11:0] REG_STAT_MAP_MISSES = 12'h10C;
  localparam logic [11:0] REG_STAT_WRITEBACKS = 12'h110;
  localparam logic [11:0] REG_STAT_SLOTS_HOT = 12'h11C;
  localparam logic [11:0] REG_STAT_SLOTS_COLD = 12'h120;
  localparam logic [11:0] REG_STAT_SLOTS_GC = 12'h124;
  localparam logic [11:0] REG_STAT_SLOTS_MAP = 12'h128;
  localparam logic [11:0] REG_STAT_ERASES = 12'h12C;
  localparam logic [11:0] REG_STAT_GC_VICTIMS = 12'h130;
  localparam logic [11:0] REG_STAT_MAP_VICTIMS = 12'h134;
  localparam logic [11:0] REG_STAT_WEAR_SWAPS = 12'h138;
  localparam logic [11:0] REG_STAT_RELOCATED = 12'h13C;
  localparam logic [11:0] REG_STAT_LOST_SWAPS = 12'h140;
  localparam logic [11:0] REG_STAT_MAP_RESERVE_OPENS = 12'h144;
  localparam logic [11:0] REG_STAT_PROG_FAILS = 12'h148;
  localparam logic [11:0] REG_STAT_ERASE_FAILS = 12'h14C;
  localparam logic [11:0] REG_STAT_RETIRED = 12'h150;
  localparam logic [11:0] REG_STAT_REMAPS = 12'h154;
  localparam logic [11:0] REG_STAT_CHECKPOINTS = 12'h160;
  localparam logic [11:0] REG_STAT_JOURNAL_RECORDS = 12'h164;
  localparam logic [11:0] REG_JOURNAL_FILL = 12'h168;

  localparam logic [31:0] BLOCK_ID = 32'h4D4D_0001;
  localparam logic [31:0] IRQ_POOL_EMPTY = 32'h1;
  localparam logic [31:0] IRQ_READ_UNC = 32'h2;
  localparam logic [31:0] IRQ_MAP_UNC = 32'h4;
  localparam logic [31:0] IRQ_PROGRAM_FAIL = 32'h8;
  localparam logic [31:0] IRQ_ERASE_FAIL = 32'h10;
  localparam logic [31:0] IRQ_OUT_OF_SPARES = 32'h20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Reset is asserted by an edge, as the asynchronous reset of the block needs one
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic s_cmd_tvalid, s_cmd_tready;
  logic [127:0] s_cmd_tdata;
  logic m_cpl_tvalid, m_cpl_tready;
  logic [127:0] m_cpl_tdata;
  logic m_fw_tvalid, m_fw_tready, m_fw_tlast;
  logic [127:0] m_fw_tdata;
  logic [MM_CHANNEL_W-1:0] m_fw_tdest;
  logic s_fs_tvalid, s_fs_tready;
  logic [127:0] s_fs_tdata;
  logic m_axi_awvalid, m_axi_awready;
  logic [MM_DRAM_ID_W-1:0] m_axi_awid;
  logic [MM_DRAM_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic [MM_DRAM_DATA_W-1:0] m_axi_wdata;
  logic [MM_DRAM_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_bvalid, m_axi_bready;
  logic [MM_DRAM_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid, m_axi_arready;
  logic [MM_DRAM_ID_W-1:0] m_axi_arid;
  logic [MM_DRAM_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid, m_axi_rready, m_axi_rlast;
  logic [MM_DRAM_ID_W-1:0] m_axi_rid;
  logic [MM_DRAM_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [11:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready, s_apb_pslverr;
  logic irq;

  mm_top #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .CACHE_SLOTS    (CACHE_SLOTS),
      .LOGICAL_PAGES  (LOGICAL_PAGES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cmd_tvalid (s_cmd_tvalid),
      .s_cmd_tready (s_cmd_tready),
      .s_cmd_tdata  (s_cmd_tdata),
      .m_cpl_tvalid (m_cpl_tvalid),
      .m_cpl_tready (m_cpl_tready),
      .m_cpl_tdata  (m_cpl_tdata),
      .m_fw_tvalid  (m_fw_tvalid),
      .m_fw_tready  (m_fw_tready),
      .m_fw_tdata   (m_fw_tdata),
      .m_fw_tlast   (m_fw_tlast),
      .m_fw_tdest   (m_fw_tdest),
      .s_fs_tvalid  (s_fs_tvalid),
      .s_fs_tready  (s_fs_tready),
      .s_fs_tdata   (s_fs_tdata),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // MODELS
  tb_top_frontend #(
      .LOGICAL_PAGES(LOGICAL_PAGES),
      .WB_BASE      (WB_BASE),
      .READ_BASE    (READ_BASE)
  ) u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata (s_cmd_tdata),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata (m_cpl_tdata)
  );

  tb_top_dram u_dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  tb_top_flash #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .DIR_BASE       (DIR_BASE),
      .GC_BASE        (GC_BASE)
  ) u_flash (
      .clk        (clk),
      .rst_n      (rst_n),
      .m_fw_tvalid(m_fw_tvalid),
      .m_fw_tready(m_fw_tready),
      .m_fw_tdata (m_fw_tdata),
      .m_fw_tlast (m_fw_tlast),
      .m_fw_tdest (m_fw_tdest),
      .s_fs_tvalid(s_fs_tvalid),
      .s_fs_tready(s_fs_tready),
      .s_fs_tdata (s_fs_tdata)
  );

  tb_top_image_monitor #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .MAP_PAGES      (MAP_PAGES),
      .DIR_BASE       (DIR_BASE),
      .BLK_BASE       (BLK_BASE)
  ) u_image (
      .clk        (clk),
      .rst_n      (rst_n),
      .m_fw_tvalid(m_fw_tvalid),
      .m_fw_tready(m_fw_tready),
      .m_fw_tdata (m_fw_tdata),
      .s_fs_tvalid(s_fs_tvalid),
      .s_fs_tready(s_fs_tready),
      .s_fs_tdata (s_fs_tdata)
  );

  // SETTINGS OF THE START-UP
  int unsigned wb_slots_setting = 4096;
  int unsigned cold_pages_setting = 32;
  int unsigned pad_timeout_setting = 512;
  int unsigned dirty_ways_setting = 8;
  int unsigned free_low_setting = 8;
  int unsigned free_critical_setting = 6;
  int unsigned die_cap_setting = 2;
  int wear_threshold_setting = -1;  // negative leaves the reset value
  int cache_limit_setting = -1;
  int spare_limit_setting = -1;
  int journal_size_setting = -1;
  int journal_high_setting = -1;
  int ckpt_closes_setting = -1;
  bit format_by_backdoor;
  bit format_keep_bad;  // the format sets CTRL bit 2 too
  bit journal_watch;  // the journal monitor follows the format and every record after it
  blk_remap_t bad_blocks[$];  // factory bad-block table, placed in DRAM before the format

  // APB MASTER
  // One process runs every access, and the tasks below only post a request and wait for it.
  typedef struct {
    bit write;
    logic [11:0] address;
    logic [31:0] data;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int unsigned apb_posted;
  int unsigned apb_served;
  logic [31:0] apb_rdata;
  logic apb_error;

  initial begin
    apb_request_t request;
    forever begin
      @(posedge clk);
      if (apb_requests.size() > 0) begin
        request = apb_requests.pop_front();
        s_apb_psel <= 1'b1;
        s_apb_penable <= 1'b0;
        s_apb_pwrite <= request.write;
        s_apb_paddr <= request.address;
        s_apb_pwdata <= request.data;
        @(posedge clk);
        s_apb_penable <= 1'b1;
        do @(posedge clk); while (!s_apb_pready);
        apb_rdata = s_apb_prdata;
        apb_error = s_apb_pslverr;
        s_apb_psel <= 1'b0;
        s_apb_penable <= 1'b0;
        if (apb_error) fail($sformatf("APB access of %03h answered pslverr", request.address));
        apb_served++;
      end
    end
  end

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    apb_requests.push_back('{write: 1'b1, address: address, data: data});
    apb_posted++;
    while (apb_served != apb_posted) @(posedge clk);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    apb_requests.push_back('{write: 1'b0, address: address, data: '0});
    apb_posted++;
    while (apb_served != apb_posted) @(posedge clk);
    data = apb_rdata;
  endtask

  task automatic apb_write_base(input logic [11:0] address, input longint unsigned base);
    apb_write(address, base[31:0]);
    apb_write(address + 12'h4, 32'(base[39:32]));
  endtask

  task automatic poll_status(input int unsigned bit_index, input int unsigned limit);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      apb_read(REG_STATUS, status);
      if (cycle - start > limit) begin
        fail($sformatf("STATUS bit %0d not set after %0d cycles", bit_index, limit));
        return;
      end
    end while (!status[bit_index]);
  endtask

  // START-UP
  task automatic start_up_body();
    logic [31:0] value;
    apb_read(REG_ID, value);
    if (value != BLOCK_ID) fail($sformatf("ID reads %08h", value));
    u_front.set_ring(wb_slots_setting);
    u_front.cold_pages = cold_pages_setting;
    apb_write_base(REG_CACHE_BASE, CACHE_BASE);
    apb_write_base(REG_DIR_BASE, DIR_BASE);
    apb_write_base(REG_BLK_BASE, BLK_BASE);
    apb_write_base(REG_SUMMARY_BASE, SUMMARY_BASE);
    apb_write_base(REG_GC_BASE, GC_BASE);
    apb_write_base(REG_JOURNAL_BASE, JOURNAL_BASE);
    apb_write_base(REG_WB_BASE, WB_BASE);
    apb_write(REG_WB_SLOTS, wb_slots_setting);
    apb_write(REG_COLD_PAGES, cold_pages_setting);
    apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
    apb_write(REG_DIRTY_WAYS, dirty_ways_setting);
    apb_write(REG_FREE_LOW, free_low_setting);
    apb_write(REG_FREE_CRITICAL, free_critical_setting);
    apb_write(REG_DIE_CAP, die_cap_setting);
    if (wear_threshold_setting >= 0) apb_write(REG_WEAR_THRESHOLD, wear_threshold_setting);
    if (cache_limit_setting >= 0) apb_write(REG_CACHE_LIMIT, cache_limit_setting);
    if (spare_limit_setting >= 0) begin
      apb_write(REG_SPARE_LIMIT, spare_limit_setting);
      u_flash.spare_limit = spare_limit_setting;
    end
    // A format clears the whole journal, and at the 2 MiB reset size that alone takes about
    // 900,000 cycles, so tests that leave the size open use 64 KiB.
    apb_write(REG_JOURNAL_SIZE, journal_size_setting >= 0 ? journal_size_setting : 32'h1_0000);
    if (journal_high_setting >= 0) apb_write(REG_JOURNAL_HIGH, journal_high_setting);
    if (ckpt_closes_setting >= 0) apb_write(REG_CKPT_CLOSES, ckpt_closes_setting);
    apb_write(REG_IRQ_ENABLE, 32'h1F);
    list_bad_blocks();
    poll_status(0, 2000000);
    if (format_by_backdoor) begin
      // The directory reads as all ones, which is what a format writes.
      fill_base  = DIR_BASE >> 5;
      fill_limit = (DIR_BASE + MAP_PAGES * 4 + 31) >> 5;
    end else begin
      if (journal_watch) begin
        jw_begin(JOURNAL_BASE, journal_size_setting >= 0 ? journal_size_setting : 32'h1_0000,
                 journal_high_setting >= 0 ? journal_high_setting : JW_RESET_HIGH,
                 ckpt_closes_setting >= 0 ? ckpt_closes_setting : JW_RESET_CLOSES, SUPERBLOCKS);
      end
      apb_write(REG_CTRL, format_keep_bad ? 32'h6 : 32'h2);
      poll_status(2, 4000000);
      if (journal_watch) jw_begin_entries(DIR_BASE, MAP_PAGES, BLK_BASE, BLOCKS);
    end
    apb_write(REG_CTRL, 32'h1);
    poll_status(3, 100000);
  endtask

  // The k-th in-range entry of a plane is expected on spare SUPERBLOCKS + k, and an entry outside
  // the geometry or past the last spare number is expected to be passed over
  int unsigned bad_spare[longint unsigned];  // block index -> spare the format should give it

  task automatic list_bad_blocks();
    int unsigned used[int unsigned];
    logic [31:0] words[$];
    logic [31:0] value;
    bad_spare.delete();
    foreach (bad_blocks[i]) begin
      int unsigned plane_key = bad_blocks[i].die * PLANES + bad_blocks[i].plane;
      int unsigned rank = used.exists(plane_key) ? used[plane_key] : 0;
      words.push_back(32'(bad_blocks[i]));
      if (bad_blocks[i].sb >= SUPERBLOCKS || bad_blocks[i].die >= DIES ||
          bad_blocks[i].plane >= PLANES || SUPERBLOCKS + rank >= 32'h1FFF)
        continue;
      used[plane_key] = rank + 1;
      bad_spare[(longint'(bad_blocks[i].sb) * DIES + bad_blocks[i].die) * PLANES +
                bad_blocks[i].plane] = SUPERBLOCKS + rank;
      u_flash.declare_bad_block(bad_blocks[i].die, bad_blocks[i].plane, bad_blocks[i].sb,
                                SUPERBLOCKS + rank);
    end
    dram_put_words(BAD_TABLE_BASE, words);
    apb_write_base(REG_BAD_TABLE_BASE, BAD_TABLE_BASE);
    apb_write(REG_BAD_TABLE_COUNT, words.size());
    apb_read(REG_BAD_TABLE_COUNT, value);
    if (value != 32'(words.size())) begin
      fail($sformatf("BAD_TABLE_COUNT reads %0d after writing %0d", value, words.size()));
    end
  endtask

  // Bad blocks in each of superblocks 0 to 7, spread over dies and planes, with several in one
  // plane
  function automatic void choose_bad_blocks(input int unsigned per_superblock);
    bad_blocks.delete();
    for (int unsigned sb = 0; sb < 8; sb++) begin
      for (int unsigned k = 0; k < per_superblock; k++) begin
        bad_blocks.push_back('{sb: sb_t'(sb), die: die_t'((sb * 3 + k * 2) % DIES),
                               plane: 2'(k % PLANES)});
      end
    end
  endfunction

  task automatic reset_pulse(input int unsigned cycles);
    #3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
  endtask

  // COMMAND HELPERS
  task automatic command(input logic [3:0] opcode, input longint unsigned lpn,
                         input int unsigned count, input bit cold = 0, input int tag = -1);
    while (!u_front.request_room()) @(posedge clk);
    u_front.enqueue(opcode, lpn, count, cold, tag);
  endtask

  task automatic read(input longint unsigned lpn, input int unsigned count);
    command(OP_READ, lpn, count);
  endtask

  task automatic write(input longint unsigned lpn, input int unsigned count, input bit cold = 0);
    command(OP_WRITE, lpn, count, cold);
  endtask

  task automatic trim(input longint unsigned lpn, input int unsigned count);
    command(OP_TRIM, lpn, count);
  endtask

  task automatic flush();
    command(OP_FLUSH, 0, 0);
  endtask

  function automatic bit flash_idle();
    foreach (u_flash.die_queue[d]) if (u_flash.die_queue[d].size() > 0) return 0;
    return u_flash.op_in_flight.num() == 0 && u_flash.fast_reads.size() == 0 &&
        u_flash.fast_programs.size() == 0 && u_flash.fast_others.size() == 0;
  endfunction

  // Waits until the front end is quiet and the flash has been idle for a while
  task automatic settle_body(input int unsigned idle_cycles);
    int unsigned idle;
    longint unsigned start;
    u_front.wait_quiet();
    idle  = 0;
    start = cycle;
    while (idle < idle_cycles) begin
      @(posedge clk);
      idle = flash_idle() ? idle + 1 : 0;
      if (cycle - start > 2000000) begin
        fail("flash still busy long after the front end went quiet");
        return;
      end
    end
  endtask

  // Short commands dominate, and one in ten (one in fifty with +short) may reach max_length
  bit short_commands;

  function automatic int unsigned pick_length(int unsigned max_length);
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < (short_commands ? 90 : 70)) return 1 + $urandom % (max_length < 8 ? max_length : 8);
    if (roll < (short_commands ? 98 : 90))
      return 1 + $urandom % (max_length < 64 ? max_length : 64);
    return 1 + $urandom % max_length;
  endfunction

  bit traffic_stop;
  bit traffic_running;

  // Random reads, writes, trims and flushes over [base, base + span)
  task automatic random_traffic(input longint unsigned commands, input longint unsigned base,
                                input longint unsigned span, input int unsigned max_length,
                                input int unsigned max_in_flight, input int unsigned read_percent,
                                input int unsigned write_percent, input int unsigned trim_percent);
    int unsigned roll;
    int unsigned length;
    longint unsigned lpn;
    traffic_running = 1;
    if (base + span > LOGICAL_PAGES) span = LOGICAL_PAGES - base;
    for (longint unsigned i = 0; i < commands && !traffic_stop; i++) begin
      while (u_front.in_flight_count() >= max_in_flight && !traffic_stop) @(posedge clk);
      if (traffic_stop) break;
      roll = $urandom % 100;
      length = pick_length(max_length);
      lpn = base + ({$urandom, $urandom} % span);
      if (lpn + length > LOGICAL_PAGES) length = LOGICAL_PAGES - lpn;
      if (roll < read_percent) begin
        read(lpn, length);
      end else if (roll < read_percent + write_percent) begin
        write(lpn, length, ($urandom % 8) == 0);
      end else if (roll < read_percent + write_percent + trim_percent) begin
        trim(lpn, length);
      end else begin
        flush();
      end
    end
    traffic_running = 0;
  endtask

  // Gives each of pages map pages a written LPN, then loads other pages until they leave the cache
  task automatic push_to_flash(input longint unsigned first_mpn, input int unsigned pages,
                               input longint unsigned evict_mpn, input int unsigned evict_pages);
    for (int unsigned i = 0; i < pages; i++) write((first_mpn + i) * 4096 + 7, 1);
    settle();
    for (int unsigned i = 0; i < evict_pages; i++) begin
      while (u_front.in_flight_count() >= 64) @(posedge clk);
      read((evict_mpn + i) * 4096 + (i % 4096), 1);
    end
    settle();
  endtask

  // EVENT COUNTS
  // A shortened test prints the count of the event it exists for, and fails below the minimum.
  function automatic void check_event(string name, longint unsigned count,
                                      longint unsigned minimum);
    $display("EVENT %s %0d need %0d", name, count, minimum);
    if (count < minimum) fail($sformatf("%s seen %0d times, fewer than %0d", name, count, minimum));
  endfunction

  // With +event_stop a test ends its traffic once its event count has been met, and then drains
  // and audits as usual.
  function automatic bit event_stop();
    return $test$plusargs("event_stop");
  endfunction

  // With +small_cache the map cache is one set of 16 ways, so that +evict_pages=200 pushes every
  // page out. The full cache hashes pages over 64 sets and needs about 1,500 eviction reads.
  function automatic void apply_small_cache();
    if ($test$plusargs("small_cache")) cache_limit_setting = 32'h0010;
  endfunction

  function automatic int unsigned eviction_reads(int unsigned full_count);
    int unsigned count;
    apply_small_cache();
    if (!$value$plusargs("evict_pages=%d", count)) count = full_count;
    return count;
  endfunction

  // Whole-page map loads caused by one read of each listed map page
  task automatic reload_map_pages(input longint unsigned pages[$], output longint unsigned loads);
    longint unsigned loads_before;
    loads_before = u_flash.map_reads;
    foreach (pages[i]) read(pages[i] * 4096 + 7, 1);
    settle();
    loads = u_flash.map_reads - loads_before;
  endtask

  // END-OF-TEST AUDIT
  // A parked victim keeps the count of a live slot whose token read failed, and the map still
  // names that slot, so its LPN reads uncorrectable while the slot counts as valid
  longint unsigned parked_live_slots;

  task automatic audit_body(input bit whole_drive);
    longint unsigned lpns[$];
    longint unsigned lpn_of_key[longint unsigned];
    longint unsigned start;
    int unsigned run;
    longint unsigned map_copies;
    longint unsigned valid_sum;
    longint unsigned expected_sum;
    logic [31:0] entry;
    logic [63:0] block_entry;
    longint unsigned key;
    longint unsigned address;
    token_t token;
    bit orphan_id[longint unsigned];

    settle_body(3000);

    // READ-BACK
    if (whole_drive) begin
      for (longint unsigned lpn = 0; lpn < LOGICAL_PAGES; lpn++) lpns.push_back(lpn);
    end else begin
      foreach (lpn_ops[lpn]) lpns.push_back(lpn);
    end
    u_front.collect_keys = 1;
    u_front.key_of_lpn.delete();
    for (int unsigned i = 0; i < lpns.size(); i += run) begin
      run = 1;
      while (i + run < lpns.size() && run < 64 && lpns[i+run] == lpns[i] + run) run++;
      while (u_front.in_flight_count() >= 128) @(posedge clk);
      read(lpns[i], run);
    end
    settle_body(3000);
    u_front.collect_keys = 0;
    foreach (u_front.key_of_lpn[lpn]) begin
      key = u_front.key_of_lpn[lpn];
      if (lpn_of_key.exists(key)) begin
        fail($sformatf("audit: LPNs %0d and %0d both read the same flash slot", lpn_of_key[key], lpn
             ));
      end
      lpn_of_key[key] = lpn;
      // GC may have moved the data and erased the slot since the read. A read of an erased slot is
      // flagged by the flash model when it happens.
      if (u_flash.slot_token.exists(key) && !u_flash.slot_usable(key)) begin
        fail($sformatf("audit: LPN %0d reads a slot of a failed program or a block left behind",
                       lpn));
      end
    end

    // DIRECTORY
    map_copies = 0;
    for (longint unsigned mpn = 0; mpn < MAP_PAGES; mpn++) begin
      entry = dram_word(DIR_BASE + mpn * 4);
      if (entry == 32'h7FFF_FFFF) begin
        if (u_flash.map_newest_image.exists(mpn)) begin
          fail($sformatf("audit: map page %0d was written back, the directory says never", mpn));
        end
        continue;
      end
      // The lost marker stands for a map page whose relocation read failed (DR-17)
      if (entry == 32'h7FFF_FFFE && u_flash.lost_map_page.exists(mpn)) continue;
      // It also stands for a page whose newest copy read uncorrectable during a rebuild
      if (entry == 32'h7FFF_FFFE && u_flash.map_newest_ppa.exists(mpn) &&
          u_flash.unc_map_copy.exists(u_flash.map_newest_ppa[mpn]))
        continue;
      map_copies++;
      key = u_flash.ppa_key(entry[30:0]);
      if (entry[31] || !u_flash.slot_usable(key)) begin
        fail($sformatf(
             "audit: directory entry %08h of map page %0d names no programmed slot", entry, mpn));
        continue;
      end
      token = u_flash.slot_token[key];
      if (token.kind != TOKEN_MAP || 64'(token.id) != mpn) begin
        fail($sformatf(
             "audit: directory of map page %0d names a slot of kind %0d id %0d",
             mpn,
             token.kind,
             token.id
             ));
      end else if (!u_flash.image_of_slot.exists(key) ||
                   u_flash.image_of_slot[key] != u_flash.map_newest_image[mpn]) begin
        fail($sformatf(
             "audit: directory of map page %0d names %08h, which does not hold the newest image (written at %08h)",
             mpn,
             entry,
             u_flash.map_newest_ppa[mpn]
             ));
      end
    end

    // VALID COUNTS
    valid_sum = 0;
    for (longint unsigned block = 0; block < BLOCKS; block++) begin
      address = BLK_BASE + block * 8;
      block_entry = {dram_word(address + 4), dram_word(address)};
      valid_sum += block_entry[63:53];
    end
    // Slots of a lost map page count as valid until GC clears and erases their superblock. They
    // are found by slot, because a failed program leaves a copy of the same data behind that
    // counts nowhere.
    orphan_slots = 0;
    orphan_id.delete();
    foreach (orphan_data[i]) orphan_id[orphan_data[i]] = 1;
    foreach (u_flash.slot_line[key]) begin
      if (orphan_id.exists(u_flash.slot_line[key][191:128]) && u_flash.slot_usable(key))
        orphan_slots++;
    end
    expected_sum = u_front.key_of_lpn.num() + 4 * map_copies + orphan_slots + parked_live_slots;
    if (valid_sum != expected_sum) begin
      audit_valid_by_superblock(map_copies);
      fail($sformatf(
           "audit: block table valid counts sum to %0d, expected %0d (%0d LPNs in flash, %0d map copies, %0d slots of lost map pages)",
           valid_sum,
           expected_sum,
           u_front.key_of_lpn.num(),
           map_copies,
           orphan_slots
           ));
    end
    $display("AUDIT %0d LPNs read back, %0d in flash, %0d map pages in flash, valid sum %0d",
             lpns.size(), u_front.key_of_lpn.num(), map_copies, valid_sum);
  endtask

  // Superblocks whose block-table valid counts differ from the LPNs and map pages found in them
  function automatic void audit_valid_by_superblock(longint unsigned map_copies);
    longint unsigned found[int unsigned];
    longint unsigned counted;
    longint unsigned key;
    logic [31:0] entry;
    int unsigned shown;
    foreach (u_front.key_of_lpn[lpn]) begin
      key = u_front.key_of_lpn[lpn];
      found[u_flash.superblock_of((key >> 4) & 255, (key >> 2) & 3, key >> 20)]++;
    end
    for (longint unsigned mpn = 0; mpn < MAP_PAGES; mpn++) begin
      entry = dram_word(DIR_BASE + mpn * 4);
      if (entry != 32'h7FFF_FFFF && entry != 32'h7FFF_FFFE) begin
        found[entry[30:0] >> (2 + mm_log2(PLANES) + mm_log2(DIES) + mm_log2(PAGES_PER_BLOCK))] += 4;
      end
    end
    shown = 0;
    for (int unsigned sb = 0; sb < SUPERBLOCKS && shown < 8; sb++) begin
      counted = 0;
      for (longint unsigned index = longint'(sb) * DIES * PLANES;
           index < longint'(sb + 1) * DIES * PLANES; index++) begin
        counted += dram_word(BLK_BASE + index * 8 + 4) >> 21;
      end
      if (counted != (found.exists(sb) ? found[sb] : 0)) begin
        $display("AUDIT superblock %0d: block table counts %0d valid slots, %0d found in flash",
                 sb, counted, found.exists(sb) ? found[sb] : 0);
        shown++;
      end
    end
  endfunction

  // SERVICES
  // Start-up, settle and audit run in one process each, so each body is compiled once.
  typedef enum int {
    SERVICE_START_UP,
    SERVICE_SETTLE,
    SERVICE_AUDIT,
    SERVICE_AUDIT_WHOLE
  } service_e;

  service_e service_kind;
  int unsigned service_posted;
  int unsigned service_served;

  initial begin
    forever begin
      @(posedge clk);
      if (service_served != service_posted) begin
        case (service_kind)
          SERVICE_START_UP: start_up_body();
          SERVICE_SETTLE: settle_body(3000);
          SERVICE_AUDIT: audit_body(0);
          default: audit_body(1);
        endcase
        service_served++;
      end
    end
  end

  task automatic service(input service_e kind);
    service_kind = kind;
    service_posted++;
    while (service_served != service_posted) @(posedge clk);
  endtask

  task automatic start_up();
    service(SERVICE_START_UP);
  endtask

  task automatic settle();
    service(SERVICE_SETTLE);
  endtask

  task automatic audit(input bit whole_drive);
    service(whole_drive ? SERVICE_AUDIT_WHOLE : SERVICE_AUDIT);
  endtask

  // MEASUREMENT AT THE TRANSLATION INTERFACE
  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    longint unsigned lpn;
  } latency_t;

  bit count_on;
  longint unsigned count_target;
  longint unsigned count_seen;
  longint unsigned count_first;
  longint unsigned count_last;
  bit latency_on;
  latency_t latency_open[longint unsigned];
  latency_t latency_log[$];

  always @(posedge clk) begin
    xlt_req_t request;
    xlt_rsp_t response;
    request  = u_dut.cmd_xlt_req;
    response = u_dut.xlt_cmd_rsp;
    if (count_on && u_dut.xlt_cmd_rsp_valid && count_seen < count_target) begin
      if (count_seen == 0) count_first = cycle;
      count_last = cycle;
      count_seen++;
    end
    if (latency_on && u_dut.xlt_cmd_rsp_valid && latency_open.exists(response.ctx)) begin
      latency_open[response.ctx].finish = cycle;
      latency_log.push_back(latency_open[response.ctx]);
      latency_open.delete(response.ctx);
    end
    if (latency_on && u_dut.cmd_xlt_req_valid && u_dut.cmd_xlt_req_ready) begin
      latency_open[request.ctx] = '{start: cycle, finish: 0, lpn: request.lpn};
    end
  end

  function automatic longint unsigned median(longint unsigned values[$]);
    values.sort();
    if (values.size() == 0) return 0;
    return values[values.size()/2];
  endfunction

  // TESTS
  task automatic test_smoke();
    start_up();
    write(100, 8);
    read(100, 8);
    read(5000, 1);
    settle();
    read(100, 8);
    settle();
    trim(100, 4);
    settle();
    read(100, 8);
    write(104, 1);
    read(104, 1);
    flush();
    settle();
    audit(0);
  endtask

  task automatic test_errors();
    start_up();
    command(4'd7, 10, 1);
    command(4'd15, 10, 1);
    command(OP_READ, 10, 0);
    command(OP_WRITE, 10, 0);
    command(OP_READ, LOGICAL_PAGES - 1, 1);
    command(OP_READ, LOGICAL_PAGES, 1);
    command(OP_READ, LOGICAL_PAGES - 1, 2);
    command(OP_WRITE, LOGICAL_PAGES - 2, 3);
    command(OP_TRIM, 64'hFFFF_FFFF, 16'hFFFF);
    command(OP_READ, 64'hFFFF_0000, 16'hFFFF);
    command(OP_FLUSH, 64'hFFFF_FFFF, 0);
    settle();

    // Busy tag: the first command cannot finish while the completion port is held
    cpl_stall_percent = 100;
    write(1000, 4);
    command(OP_READ, 2000, 200, 0, 17);
    repeat (20) @(posedge clk);
    command(OP_WRITE, 3000, 1, 0, 17);
    command(OP_FLUSH, 0, 0, 0, 17);
    repeat (400) @(posedge clk);
    cpl_stall_percent = 10;
    settle();
    read(1000, 4);
    read(3000, 1);

    // Pages named by the failed commands must still read zero
    read(10, 1);
    read(LOGICAL_PAGES - 2, 2);
    settle();
    audit(0);
  endtask

  task automatic test_mixed_random(input longint unsigned commands, input longint unsigned span,
                                   input int unsigned max_length, input int unsigned in_flight,
                                   input bit whole_drive);
    void'($value$plusargs("commands=%d", commands));
    start_up();
    random_traffic(commands, 0, span, max_length, in_flight, 45, 35, 12);
    settle();
    audit(whole_drive);
  endtask

  // Mixed traffic over the whole drive, where the map is several times the map cache
  task automatic test_mixed_evictions();
    longint unsigned commands;
    bit touched_pages[longint unsigned];
    logic [31:0] misses;
    logic [31:0] writebacks;
    if (!$value$plusargs("commands=%d", commands)) commands = 200000;
    start_up();
    random_traffic(commands, 0, LOGICAL_PAGES, 256, 256, 45, 35, 12);
    settle();

    apb_read(REG_STAT_MAP_MISSES, misses);
    apb_read(REG_STAT_WRITEBACKS, writebacks);
    foreach (lpn_ops[lpn]) touched_pages[lpn>>12] = 1;
    $display("COVER map pages touched %0d, map-cache slots %0d", touched_pages.num(), CACHE_SLOTS);
    $display("COVER map misses %0d, write-backs %0d, whole-page map loads %0d", misses, writebacks,
             u_flash.map_reads);
    if (touched_pages.num() < 4 * CACHE_SLOTS) begin
      fail($sformatf("%0d map pages touched, fewer than four times the %0d map-cache slots",
                     touched_pages.num(), CACHE_SLOTS));
    end
    if (misses == 0) fail("no map miss counted");
    if (writebacks == 0) fail("no write-back counted");
    if (u_flash.map_reads == 0) fail("no map page loaded from flash");
    audit(0);
  endtask

  task automatic test_fresh_drive_misses();
    localparam int unsigned LOADS_NEEDED = 50;
    longint unsigned mpn;
    int unsigned rounds;
    logic [31:0] misses;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1500;
    apply_small_cache();
    start_up();
    for (int unsigned i = 0; i < rounds; i++) begin
      mpn = (i * 7) % MAP_PAGES;
      while (u_front.in_flight_count() >= 64) @(posedge clk);
      if (i % 3 == 0) write(mpn * 4096 + (i % 4000), 1 + i % 8);
      else read(mpn * 4096 + (i % 4000), 1 + i % 8);
    end
    settle();

    // With +event_stop the second pass ends at the load it needs
    for (int unsigned i = 0; i < rounds; i++) begin
      if (event_stop() && u_flash.map_reads >= LOADS_NEEDED) break;
      mpn = (i * 7) % MAP_PAGES;
      while (u_front.in_flight_count() >= 64) @(posedge clk);
      read(mpn * 4096 + (i % 4000), 1 + i % 8);
    end
    settle();
    apb_read(REG_STAT_MAP_MISSES, misses);
    check_event("map_misses", misses, rounds);
    check_event("written_back_page_loads", u_flash.map_reads, LOADS_NEEDED);
    audit(0);
  endtask

  task automatic test_cache_churn();
    localparam longint unsigned CHURN_PART = 50;
    localparam int unsigned WRITEBACKS_NEEDED = 200;
    localparam int unsigned LOADS_NEEDED = 10;
    longint unsigned commands;
    logic [31:0] writebacks;
    if (!$value$plusargs("commands=%d", commands)) commands = 3000;
    dirty_ways_setting = 2;
    apply_small_cache();
    start_up();

    // With +event_stop the traffic runs in parts until both counts are met
    for (longint unsigned sent = 0; sent < commands; sent += CHURN_PART) begin
      random_traffic(commands - sent < CHURN_PART ? commands - sent : CHURN_PART, 0, LOGICAL_PAGES,
                     4, 96, 50, 40, 10);
      if (!event_stop()) continue;
      apb_read(REG_STAT_WRITEBACKS, writebacks);
      if (writebacks >= WRITEBACKS_NEEDED && u_flash.map_reads >= LOADS_NEEDED) break;
    end
    settle();

    apb_read(REG_STAT_WRITEBACKS, writebacks);
    check_event("writebacks", writebacks, WRITEBACKS_NEEDED);
    check_event("written_back_page_loads", u_flash.map_reads, LOADS_NEEDED);
    audit(0);
  endtask

  task automatic test_coalescing(input bit with_trims);
    longint unsigned loads_before;
    longint unsigned base;
    int unsigned evict_pages;
    dirty_ways_setting = 0;
    evict_pages = eviction_reads(1500);
    start_up();
    push_to_flash(100, 16, 1000, evict_pages);
    loads_before = u_flash.map_reads;
    for (int unsigned page = 0; page < 16; page++) begin
      base = (100 + page) * 4096;
      for (int unsigned i = 0; i < 24; i++) begin
        if (with_trims && i % 3 == 1) trim(base + ($urandom % 16), 1 + $urandom % 4);
        else if (with_trims && i % 3 == 2) write(base + ($urandom % 16), 1);
        else read(base + ($urandom % 16), 1 + $urandom % 4);
      end
    end
    settle();
    $display("COVER map loads for 16 pages: %0d", u_flash.map_reads - loads_before);
    if (u_flash.map_reads - loads_before > 16) begin
      fail($sformatf(
           "%0d map loads for 16 map pages, so misses did not share a load",
           u_flash.map_reads - loads_before
           ));
    end
    check_event("shared_page_loads", u_flash.map_reads - loads_before, 12);
    audit(0);
  endtask

  task automatic test_reset_midtraffic();
    logic [31:0] value;
    longint unsigned commands;
    if (!$value$plusargs("commands=%d", commands)) commands = 2000;
    start_up();
    fork
      random_traffic(100000, 0, 200000, 64, 128, 45, 40, 10);
    join_none
    repeat (20000 + $urandom % 20000) @(posedge clk);
    traffic_stop = 1;
    while (traffic_running) @(posedge clk);
    reset_pulse(20);
    model_reset();
    fill_base  = 0;
    fill_limit = 0;
    // A command waits on the port and a register is read from the first cycle after reset
    read(5, 1);
    apb_read(REG_ID, value);
    if (value != BLOCK_ID) fail($sformatf("ID reads %08h in the first access after reset", value));
    repeat (10) @(posedge clk);
    traffic_stop = 0;
    start_up();
    random_traffic(commands, 0, 200000, 64, 128, 45, 40, 10);
    settle();
    audit(0);
  endtask

  task automatic test_host_read_uncorrectable();
    logic [31:0] value;
    start_up();
    write(777, 1);
    settle();
    u_flash.unc_lpn[777] = 1;
    u_front.log_done = 1;
    read(777, 1);
    settle();
    if (u_front.done_log.size() != 1 || u_front.done_log[0].status != ST_UNCORRECTABLE) begin
      fail("read of the failed slot did not complete uncorrectable");
    end
    apb_read(REG_UNC_LPN, value);
    if (value != 777) fail($sformatf("UNC_LPN reads %0d", value));
    apb_read(REG_IRQ_STATUS, value);
    if (!(value & IRQ_READ_UNC) || !irq) fail("uncorrectable read interrupt not raised");
    apb_write(REG_IRQ_STATUS, IRQ_READ_UNC);
    apb_read(REG_IRQ_STATUS, value);
    if (value & IRQ_READ_UNC) fail("uncorrectable read interrupt not cleared");
    read(777, 1);
    settle();
    audit(0);
  endtask

  // A failed program is only counted and raised in this release, and its data reads back
  task automatic test_program_fail();
    logic [31:0] value;
    start_up();
    u_flash.program_fail_next = 1;
    write(2000, 16);
    settle();
    if (u_flash.program_fail_next != 0) fail("no program took the injected failure");
    apb_read(REG_IRQ_STATUS, value);
    if (!(value & IRQ_PROGRAM_FAIL) || !irq) fail("program fail interrupt not raised");
    read(2000, 16);
    settle();
    audit(0);
  endtask

  task automatic test_map_read_uncorrectable();
    logic [31:0] value;
    longint unsigned mpn;
    int unsigned evict_pages;
    if (!$value$plusargs("evict_pages=%d", evict_pages)) evict_pages = 1500;
    dirty_ways_setting = 0;
    // One set of 16 ways, so the eviction reads push out the page under test whatever way the
    // replacement picks
    cache_limit_setting = 32'h0010;
    start_up();
    push_to_flash(100, 4, 1000, evict_pages);
    mpn = 101;
    u_flash.unc_map_page[mpn] = 1;
    u_front.log_done = 1;
    for (int unsigned i = 0; i < 12; i++) read(mpn * 4096 + i * 300, 1);
    settle();
    if (u_flash.map_unc_events != 1) begin
      fail($sformatf("%0d uncorrectable map loads, expected one", u_flash.map_unc_events));
    end
    foreach (u_front.done_log[i]) begin
      if (u_front.done_log[i].status != ST_UNCORRECTABLE) begin
        fail($sformatf(
             "waiter on the failed map page (LPN %0d) completed with status %0d",
             u_front.done_log[i].lpn,
             u_front.done_log[i].status
             ));
      end
    end
    apb_read(REG_IRQ_STATUS, value);
    if (!(value & IRQ_MAP_UNC)) fail("map page uncorrectable interrupt not raised");
    u_front.log_done = 0;
    read(mpn * 4096 + 7, 1);
    read(mpn * 4096 + 4000, 8);
    settle();
    write(mpn * 4096 + 7, 2);
    trim(mpn * 4096 + 4001, 2);
    settle();
    read(mpn * 4096 + 6, 4);
    read(mpn * 4096 + 4000, 4);
    settle();
    audit(0);
  endtask

  task automatic test_release_fence_skew();
    longint unsigned lpn;
    wb_slots_setting = 16;
    flash_fast = 1;
    dram_latency_mean = 20;
    dram_latency_spread = 5;
    dram_read_skew[MM_CLIENT_XLT] = 400;
    start_up();
    for (int unsigned round = 0; round < 150; round++) begin
      lpn = 4096 * (round % 8) + round;
      write(lpn, 1);
      while (u_front.in_flight_count() != 0) @(posedge clk);
      for (int unsigned i = 0; i < 12; i++) begin
        read(lpn, 1);
        repeat (10) @(posedge clk);
      end
      write(lpn + 50000, 1);
    end
    settle();
    dram_read_skew[MM_CLIENT_XLT] = 0;
    $display("COVER reads from the write buffer after the program finished: %0d",
             u_front.wb_reads_after_program);
    if (u_front.wb_reads_after_program == 0) fail("no read saw a slot after its program finished");
    audit(0);
  endtask

  task automatic test_writeback_redirty();
    logic [31:0] writebacks;
    longint unsigned pages[$];
    longint unsigned reloads;
    int unsigned evict_pages;
    dirty_ways_setting = 0;
    evict_pages = eviction_reads(1500);
    start_up();
    for (int unsigned round = 0; round < 400; round++) begin
      while (u_front.in_flight_count() >= 32) @(posedge clk);
      write((round % 4) * 4096 + ($urandom % 64), 1 + $urandom % 4);
      if (round % 5 == 0) repeat (50) @(posedge clk);
    end
    settle();
    apb_read(REG_STAT_WRITEBACKS, writebacks);
    check_event("writebacks", writebacks, 8);
    push_to_flash(2000, 0, 1000, evict_pages);
    pages = '{0, 1, 2, 3};
    reload_map_pages(pages, reloads);
    check_event("updated_page_reloads", reloads, 1);
    audit(0);
  endtask

  // A lone write holds the oldest slot of the ring in a partly filled unit, once on an idle drive
  // and once while cold writes keep arriving, and must be released long before the pad timeout.
  task automatic test_oldest_slot_pad();
    int unsigned slot;
    longint unsigned start;
    longint unsigned waited[2];
    cpl_desc_t cpl;
    pad_timeout_setting = 65535;
    start_up();
    write(50000, 40, 1);
    settle();
    for (int round = 0; round < 2; round++) begin
      slot = u_front.ring_head;
      start = cycle;
      write(7000 + round, 1);
      traffic_stop = round == 0;
      fork
        begin
          for (int unsigned i = 0; !traffic_stop; i++) begin
            while (u_front.in_flight_count() >= 2) @(posedge clk);
            write(60000 + i * 40, 32, 1);
          end
        end
      join_none
      forever begin
        @(negedge clk);
        cpl = cpl_desc_t'(m_cpl_tdata);
        if (m_cpl_tvalid && m_cpl_tready && cpl.kind == CPL_WB_RELEASE && int'(cpl.wb_slot) == slot)
          break;
        if (cycle - start > 65535) break;
      end
      traffic_stop = 1;
      waited[round] = cycle - start;
      $display("MEASURE oldest_slot_release_%0s %0d", round == 0 ? "idle" : "cold_flow",
               waited[round]);
      if (waited[round] > 16384) begin
        fail($sformatf("slot %0d released %0d cycles after its write, pad timeout 65535", slot,
                       waited[round]));
      end
      wait fork;
      traffic_stop = 0;
      settle();
    end
    read(7000, 2);
    settle();
    audit(0);
  endtask

  task automatic test_translation_throughput(input bit with_bad_blocks);
    longint unsigned lpns[$];
    longint unsigned spare_before;
    longint unsigned base;
    real throughput;
    flash_fast = 1;
    die_cap_setting = 15;
    dram_latency_mean = 80;
    dram_latency_spread = 20;
    dram_ar_stall_percent = 6;
    dram_r_stall_percent = 6;
    dram_aw_stall_percent = 0;
    dram_w_stall_percent = 0;
    dram_b_stall_percent = 0;
    cpl_stall_percent = 6;
    fw_stall_percent = 6;
    // One block in 32 of each superblock that holds the data, above the usual factory rate
    if (with_bad_blocks) choose_bad_blocks(1);
    start_up();

    // PREPARATION
    for (int unsigned page = 0; page < 256; page++) begin
      base = longint'(page) * 4096 + ($urandom % 4000);
      write(base, 32);
      for (int unsigned i = 0; i < 32; i++) lpns.push_back(base + i);
    end
    settle();

    // MEASURED SET
    count_target = 100000;
    count_seen = 0;
    count_on = 1;
    spare_before = u_flash.spare_accesses;
    for (int unsigned i = 0; i < 100000; i++) read(lpns[$urandom%lpns.size()], 1);
    settle();
    count_on   = 0;
    throughput = real'(count_seen) / real'(count_last - count_first + 1);
    if (with_bad_blocks) begin
      $display("MEASURE translation_throughput_badblocks %0.4f", throughput);
      $display("MEASURE translation_badblock_reads %0d", u_flash.spare_accesses - spare_before);
      if (u_flash.spare_accesses == spare_before) fail("no measured read reached a spare block");
    end else begin
      $display("MEASURE translation_throughput %0.4f", throughput);
    end
    $display("MEASURE translation_window_cycles %0d", count_last - count_first + 1);
    check_event("measured_hits", count_seen, 100000);
    if (count_seen != 100000) fail($sformatf("%0d responses counted", count_seen));
    if (throughput < 0.85) fail($sformatf("translation throughput %0.4f below 0.85", throughput));
    audit(0);
  endtask

  // Mixed traffic over a drive with factory bad blocks: the flash model fails any access to a bad
  // block, so every read, program and erase of them has to reach the spare
  task automatic test_factory_bad_blocks();
    longint unsigned commands;
    if (!$value$plusargs("commands=%d", commands)) commands = 2000;
    choose_bad_blocks(4);
    start_up();
    random_traffic(commands, 0, 200000, 256, 64, 45, 35, 12);
    settle();
    audit(0);
    check_event("spare_accesses", u_flash.spare_accesses, 32);
  endtask

  // Returns the median hit latency and the peak number of slow misses in flight
  task automatic latency_run(input bit with_misses, input longint unsigned miss_first,
                             input longint unsigned threshold, output longint unsigned hit_median,
                             output longint unsigned peak_misses);
    longint unsigned hit_latencies[$];
    longint unsigned events[$];
    longint unsigned mpn;
    int unsigned level;
    latency_log.delete();
    latency_open.delete();
    latency_on = 1;
    for (int unsigned i = 0; i < 1200; i++) begin
      if (with_misses && i % 2 == 1) read((miss_first + i / 2) * 4096 + 7, 1);
      else read(($urandom % 128) * 4096 + $urandom % 4096, 1);
    end
    settle();
    latency_on = 0;
    foreach (latency_log[i]) begin
      mpn = latency_log[i].lpn >> 12;
      if (mpn < 128) begin
        hit_latencies.push_back(latency_log[i].finish - latency_log[i].start);
      end else if (latency_log[i].finish - latency_log[i].start > threshold) begin
        events.push_back(latency_log[i].start * 2 + 1);
        events.push_back(latency_log[i].finish * 2);
      end
    end
    if (latency_log.size() != 1200) begin
      fail($sformatf(
           "%0d of 1,200 requests matched at the translation interface", latency_log.size()));
    end
    hit_median = median(hit_latencies);
    events.sort();
    level = 0;
    peak_misses = 0;
    foreach (events[i]) begin
      if (events[i] % 2 == 1) level++;
      else level--;
      if (level > peak_misses) peak_misses = level;
    end
  endtask

  task automatic test_hit_latency();
    longint unsigned miss_free;
    longint unsigned with_misses;
    longint unsigned unused;
    longint unsigned peak;
    longint unsigned loads_before;
    dram_latency_mean = 80;
    dram_latency_spread = 20;
    dram_ar_stall_percent = 6;
    dram_r_stall_percent = 6;
    dram_aw_stall_percent = 0;
    dram_w_stall_percent = 0;
    dram_b_stall_percent = 0;
    cpl_stall_percent = 6;
    fw_stall_percent = 6;
    dirty_ways_setting = 0;
    start_up();

    // PREPARATION
    push_to_flash(200, 600, 1000, 1600);
    for (int unsigned page = 0; page < 128; page++) read(longint'(page) * 4096, 1);
    settle();

    latency_run(0, 200, 0, miss_free, unused);
    loads_before = u_flash.map_reads;
    latency_run(1, 200, 2 * miss_free, with_misses, peak);
    $display("MEASURE hit_latency_miss_free_median %0d", miss_free);
    $display("MEASURE hit_latency_with_misses_median %0d", with_misses);
    $display("MEASURE hit_latency_ratio %0.3f", real'(with_misses) / real'(miss_free));
    $display("MEASURE misses_in_flight_peak %0d", peak);
    $display("MEASURE map_loads_during_run %0d", u_flash.map_reads - loads_before);
    if (real'(with_misses) > 1.2 * real'(miss_free)) begin
      fail($sformatf("median hit latency %0d with misses is above 1.2 x %0d", with_misses, miss_free
           ));
    end
    check_event("misses_in_flight_peak", peak, 200);
    audit(0);
  endtask

  task automatic test_fill_drive();
    logic [31:0] value;
    longint unsigned lpn;
    longint unsigned start;
    int unsigned reads_before;
    // Raised watermarks let a large drive reach the critical one after a few superblocks
    void'($value$plusargs("free_low=%d", free_low_setting));
    void'($value$plusargs("free_critical=%d", free_critical_setting));
    start_up();
    lpn   = 0;
    start = cycle;
    while (!irq && cycle - start < 3000000) begin
      while (u_front.in_flight_count() >= 16 && !irq) @(posedge clk);
      if (irq) break;
      write(lpn, 16);
      lpn = (lpn + 16) % (LOGICAL_PAGES - 16);
    end
    if (!irq) begin
      fail("pool empty never raised while filling the drive");
      return;
    end
    apb_read(REG_IRQ_STATUS, value);
    check_event("pool_empty_status", (value & IRQ_POOL_EMPTY) != 0, 1);
    $display("COVER pool empty after %0d pages written", u_front.pages_written);

    // Reads still complete while writes wait
    repeat (20000) @(posedge clk);
    u_front.log_done = 1;
    write(100, 4);
    for (int unsigned i = 0; i < 8; i++) read(i * 500, 4);
    repeat (30000) @(posedge clk);
    reads_before = 0;
    foreach (u_front.done_log[i]) if (u_front.done_log[i].opcode == OP_READ) reads_before++;
    if (reads_before != 8)
      fail($sformatf("%0d of 8 reads completed while writes wait", reads_before));
    u_front.log_done = 0;

    // Read-back of the whole drive with the writes still waiting
    for (longint unsigned i = 0; i < LOGICAL_PAGES; i += 64) begin
      while (u_front.in_flight_count() >= 64) @(posedge clk);
      read(i, (LOGICAL_PAGES - i) < 64 ? LOGICAL_PAGES - i : 64);
    end
    start = cycle;
    while (u_front.open_read.num() > 0 && cycle - start < 500000) @(posedge clk);
    if (u_front.open_read.num() > 0) fail("read-back did not finish while writes wait");
  endtask

  task automatic test_range_default();
    format_by_backdoor = 1;
    start_up();
    command(OP_READ, 64'd1874999999, 1);
    command(OP_READ, 64'd1875000000, 1);
    command(OP_READ, 64'd1874999999, 2);
    command(OP_WRITE, 64'd1875000000, 1);
    command(OP_TRIM, 64'hFFFF_FFFF, 1);
    command(OP_READ, 64'd1874999800, 200);
    u_front.wait_quiet(500000);
  endtask

`ifdef TB_TOP_TEST_FILES
  `include "tb_top_gc_tests.svh"
  `include "tb_top_erase_cut_tests.svh"
  `include "tb_top_fail_tests.svh"
  `include "tb_top_summary_tests.svh"
  `include "tb_top_fail_directed_tests.svh"
  `include "tb_top_journal_tests.svh"
  `include "tb_top_badblock_tests.svh"
  `include "tb_top_flush_tests.svh"
  `include "tb_top_keepbad_tests.svh"
  `include "tb_top_rebuild_tests.svh"
  `include "tb_top_power_cut_tests.svh"
  `include "tb_top_rebuild_room_tests.svh"
  `include "tb_top_stamp_tests.svh"
  `include "tb_top_image_check_tests.svh"
  `include "tb_top_image_tests.svh"
  `include "tb_top_image_loss_tests.svh"
  `include "tb_top_rebuild_hang_tests.svh"
  `include "tb_top_rebuild_pool_tests.svh"
  `include "tb_top_rebuild_count_tests.svh"
  `include "tb_top_rebuild_floor_tests.svh"
  `include "tb_top_rebuild_reserve_tests.svh"
  `include "tb_top_register_tests.svh"
  `include "tb_top_reset_tests.svh"
  `include "tb_top_port_fault_tests.svh"
  `include "tb_top_pool_tests.svh"
  `include "tb_top_rebuild_loss_tests.svh"
  `include "tb_top_rebuild_spec_tests.svh"
  `include "tb_top_rebuild_steps.svh"
  `include "tb_top_tag_tests.svh"
  `include "tb_top_rebuild_judge_tests.svh"
  `include "tb_top_format_check_tests.svh"
  `include "tb_top_rebuild_check_tests.svh"
  `include "tb_top_soak_case_tests.svh"
  `include "tb_top_rebuild_cut_check_tests.svh"
`endif
  `include "tb_top_format_drain_tests.svh"
`ifdef TB_TOP_FORMAT_WAIT_TESTS
  `include "tb_top_format_wait_tests.svh"
  `include "tb_top_format_take_tests.svh"
`endif

  // WATCHDOG AND RESULT
  longint unsigned max_cycles;
  string test_name;

  function automatic int unsigned checker_errors();
    return u_dut.u_top_chk.errors;
  endfunction

  task automatic finish_test();
    int unsigned total;
    total = error_count + checker_errors();
    if (u_dut.u_top_chk.open_commands() != 0 && test_name != "fill_drive") begin
      fail($sformatf("%0d commands never got a command done", u_dut.u_top_chk.open_commands()));
      total++;
    end
    $display(
        "STATS cycles %0d accepted %0d completed %0d pages: written %0d trimmed %0d flash %0d buffer %0d zero %0d unc %0d, actions %0d releases %0d flushes %0d, map loads %0d programs %0d",
        cycle, u_front.accepted_count, u_front.completed_count, u_front.pages_written,
        u_front.pages_trimmed, u_front.pages_read_flash, u_front.pages_read_wb,
        u_front.pages_read_zero, u_front.pages_read_unc, u_front.actions_seen,
        u_front.releases_seen, u_front.flushes_done, u_flash.map_reads, u_flash.programs);
    if (u_flash.erases > 0) begin
      $display(
          "GC cycles %0d die erases %0d erase fails %0d, slots programmed: host %0d moved %0d map %0d summary %0d pad %0d, GC reads %0d summary reads %0d token reads %0d map relocations %0d",
          cycle, u_flash.erases, u_flash.erase_fails, u_flash.slots_host, u_flash.slots_moved,
          u_flash.slots_map, u_flash.slots_summary, u_flash.slots_pad, u_flash.gc_reads,
          u_flash.summary_reads, u_flash.token_reads, u_flash.map_relocations);
    end
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total);
    $finish;
  endtask

  // Progress lines every 200,000 cycles
  longint unsigned xlt_requests;
  longint unsigned xlt_responses;
  longint unsigned fw_busy_cycles;
  longint unsigned xlt_stall_cycles;
  longint unsigned cmd_stall_cycles;

  always @(posedge clk) begin
    if (u_dut.cmd_xlt_req_valid && u_dut.cmd_xlt_req_ready) xlt_requests++;
    if (u_dut.xlt_cmd_rsp_valid) xlt_responses++;
    if (m_fw_tvalid) fw_busy_cycles++;
    if (u_dut.cmd_xlt_req_valid && !u_dut.cmd_xlt_req_ready) xlt_stall_cycles++;
    if (s_cmd_tvalid && !s_cmd_tready) cmd_stall_cycles++;
    if (cycle % 200000 == 0 && cycle != 0) begin
      $display(
          "PROGRESS cycle %0d accepted %0d completed %0d xlt requests %0d responses %0d dram reads %0d writes %0d flash reads %0d programs %0d map loads %0d fw valid cycles %0d xlt stalls %0d command stalls %0d dram reads outstanding on average %0.1f",
          cycle, u_front.accepted_count, u_front.completed_count, xlt_requests, xlt_responses,
          u_dram.reads_total, u_dram.writes_total, u_flash.host_reads, u_flash.programs,
          u_flash.map_reads, fw_busy_cycles, xlt_stall_cycles, cmd_stall_cycles,
          real'(u_dram.outstanding_sum) / real'(cycle));
    end
  end

  // A failed check ends the run a few thousand cycles later, so that a failing test costs no
  // more than the cycles to its first error and the drain keeps the context of that error.
  localparam int unsigned FAIL_DRAIN_CYCLES = 2000;
  longint unsigned fail_stop_cycle;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    fail_stop_cycle = 0;
    forever begin
      @(posedge clk);
      if (fail_stop_cycle == 0 && (error_count + checker_errors()) != 0) begin
        fail_stop_cycle = cycle + FAIL_DRAIN_CYCLES;
      end
      if (fail_stop_cycle != 0 && cycle >= fail_stop_cycle) begin
        $display("STOP at cycle %0d, %0d cycles after the first failed check", cycle,
                 FAIL_DRAIN_CYCLES);
        u_front.show_in_flight(8);
        $display("POOL %0d free superblocks", u_dut.blk_sched_free_count);
        finish_test();
      end
      if (cycle >= max_cycles) begin
        fail($sformatf("watchdog: test %s still running at cycle %0d", test_name, cycle));
        u_front.show_in_flight(8);
        $display("FLASH %0d operations in flight, idle %0d", u_flash.op_in_flight.num(),
                 flash_idle());
        $display("POOL %0d free superblocks", u_dut.blk_sched_free_count);
        finish_test();
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    error_count = 0;
    oldest_read_accept = NEVER;
    cpl_stall_percent = 10;
    fw_stall_percent = 10;
    dram_ar_stall_percent = 10;
    dram_r_stall_percent = 10;
    dram_aw_stall_percent = 10;
    dram_w_stall_percent = 10;
    dram_b_stall_percent = 10;
    dram_latency_mean = 40;
    dram_latency_spread = 30;
    flash_fast = $test$plusargs("fast");
    short_commands = $test$plusargs("short");
    repeat (10) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // A bench file defines only the groups of the tests it runs, because every test compiled in
    // adds to one huge test function. A test outside its bench's groups fails as unknown.
    case (test_name)
      "smoke": test_smoke();
      "mixed_random": test_mixed_random(4000, 200000, 256, 64, 0);
      "mixed_small": test_mixed_random(800, LOGICAL_PAGES, 16, 32, 1);
      "mixed_evictions": test_mixed_evictions();
      "fill_drive": test_fill_drive();
      "range_default_geometry": test_range_default();
`ifdef TB_TOP_HOST_TESTS
      "errors": test_errors();
      "mixed_200k": test_mixed_random(200000, 2000000, 256, 256, 0);
      "fresh_drive_misses": test_fresh_drive_misses();
      "cache_churn": test_cache_churn();
      "coalescing": test_coalescing(0);
      "trim_loading_page": test_coalescing(1);
      "reset_midtraffic": test_reset_midtraffic();
      "host_read_uncorrectable": test_host_read_uncorrectable();
      "map_read_uncorrectable": test_map_read_uncorrectable();
      "program_fail": test_program_fail();
      "release_fence_skew": test_release_fence_skew();
      "writeback_redirty": test_writeback_redirty();
      "oldest_slot_pad": test_oldest_slot_pad();
      "translation_throughput": test_translation_throughput(0);
      "translation_throughput_badblocks": test_translation_throughput(1);
      "factory_bad_blocks": test_factory_bad_blocks();
      "hit_latency": test_hit_latency();
      "bad_table_2pct": test_bad_table_2pct();
      "translation_throughput_badblocks_2pct": test_translation_throughput_2pct();
      "program_fail_hot": test_program_fail_stream(STREAM_HOT, 0);
      "program_fail_cold": test_program_fail_stream(STREAM_COLD, 0);
      "program_fail_map": test_program_fail_stream(STREAM_MAP, 0);
      "program_fail_hot_no_spare": test_program_fail_stream(STREAM_HOT, 1);
      "program_fail_cold_no_spare": test_program_fail_stream(STREAM_COLD, 1);
      "program_fail_map_no_spare": test_program_fail_stream(STREAM_MAP, 1);
      "program_fail_spare_fails": test_program_fail_spare_fails();
      "program_fail_in_flight": test_program_fail_in_flight();
      "program_fail_random": test_program_fail_random();
      "program_fail_buffered_reads": test_program_fail_buffered_reads();
      "program_fail_same_block": test_program_fail_same_block();
      "program_fail_two_planes": test_program_fail_two_planes();
      "writeback_pass_reads": test_writeback_pass_reads();
      "port_block_fields": test_port_block_fields();
      "tag_refused_held": test_tag_refused_held();
`endif
`ifdef TB_TOP_GC_TESTS
      "gc_bad_table_2pct": test_gc_bad_table_2pct();
      "gc_write_amplification": test_gc_write_amplification();
      "gc_overwrite": test_gc_overwrite();
      "gc_host_overwrite_during_copy": test_gc_host_overwrite_during_copy();
      "gc_flush_critical": test_gc_flush_critical();
      "gc_critical_watermark_misses": test_gc_critical_watermark_misses();
      "gc_map_superblock_load_race": map_victim_race(30, 64, 30, 0);
      "erase_fence_parked_miss": map_victim_race(70, 256, 30, 1);
      "gc_victim_after_map_unc": test_gc_victim_after_map_unc();
      "gc_closed_superblock_programs_queued": test_gc_closed_superblock_programs_queued();
      "reserve_full_drive_overwrite": test_reserve_full_drive_overwrite();
      "wear_leveling": test_wear_leveling();
      "gc_week": test_gc_week();
      "gc_program_fail": test_gc_program_fail(0);
      "gc_program_fail_no_spare": test_gc_program_fail(1);
      "gc_erase_fail": test_gc_erase_fail(0);
      "gc_erase_fail_no_spare": test_gc_erase_fail(1);
      "gc_read_uncorrectable": test_gc_read_uncorrectable();
      "power_cut_journal": test_power_cut_journal();
      "power_cut_flush": test_power_cut_flush();
      "power_cut_random": test_power_cut_random();
      "power_cut_soak": test_power_cut_soak();
      "power_cut_r2_1_stale_token": test_power_cut_r2_1_stale_token();
      "power_cut_r2_2_image_superblocks": test_power_cut_r2_2_image_superblocks();
      "power_cut_r2_3_checkpoint_opens": test_power_cut_r2_3_checkpoint_opens();
      "power_cut_r2_6_trim_after_buffered_write": test_power_cut_r2_6_trim_after_buffered_write();
      "power_cut_dr13_map_writeback_gc": test_power_cut_dr13_map_writeback_gc();
      "power_cut_dr14_checkpoint_overwrite": test_power_cut_dr14_checkpoint_overwrite();
      "power_cut_dr15_trim_storm": test_power_cut_dr15_trim_storm();
      "power_cut_dr20_relocated_victim_erased": test_power_cut_dr20_relocated_victim_erased();
      "power_cut_dr21_remap_on_spare": test_power_cut_dr21_remap_on_spare();
      "power_cut_dr22_twice": test_power_cut_dr22_twice();
      "power_cut_victim_erase": test_power_cut_victim_erase();
      "power_cut_reused_victim": test_power_cut_reused_victim();
      "power_cut_during_rebuild": test_power_cut_during_rebuild();
      "gc_program_fail_last_page": test_gc_program_fail_last_page();
      "gc_summary_program_fail": test_gc_summary_program_fail();
      "gc_erase_fail_spare_fails": test_gc_erase_fail_spare_fails();
      "gc_fail_mixed_random": test_gc_fail_mixed_random();
      "gc_fail_data_then_summary_die": test_gc_fail_data_then_summary_die();
      "gc_map_read_uncorrectable": test_gc_map_read_uncorrectable();
      "gc_summary_read_uncorrectable": test_gc_summary_read_uncorrectable();
      "gc_summary_die_no_plane": test_gc_summary_die_no_plane();
      "checkpoint_flush_storm": test_checkpoint_flush_storm();
      "checkpoint_root_open_superblocks": test_checkpoint_root_open_superblocks();
      "journal_trim_storm": test_journal_trim_storm();
      "journal_watermark_closes": test_journal_watermark_closes();
      "checkpoint_deltas": test_checkpoint_deltas();
      "journal_write_ahead": test_journal_write_ahead();
      "checkpoint_full_cache_small_journal": test_checkpoint_full_cache_small_journal();
      "checkpoint_reserve_trim_storm": test_checkpoint_reserve_trim_storm();
      "journal_register_clamps": test_journal_register_clamps();
      "checkpoint_opens_during_writeback": test_checkpoint_opens_during_writeback();
      "keep_bad_blocks": test_keep_bad_blocks();
      "rebuild_registers": test_rebuild_registers();
      "rebuild_fresh_drive": test_rebuild_fresh_drive();
      "rebuild_after_flush": test_rebuild_after_flush();
      "rebuild_clean_stop": test_rebuild_clean_stop();
      "rebuild_flush_readback": test_rebuild_flush_readback();
      "rebuild_map_stamp_after_reset": test_rebuild_map_stamp_after_reset();
      "rebuild_cut_during_swaps": test_rebuild_cut_during_swaps();
      "image_mixed_traffic": test_image_mixed_traffic();
      "image_rollover": test_image_rollover();
      "image_check_program_fail": test_image_check_program_fail(0);
      "image_check_program_fail_no_spare": test_image_check_program_fail(1);
      "image_check_erase_fail": test_image_check_erase_fail();
      "image_check_gc_pressure": test_image_check_gc_pressure();
      "keep_bad_format": test_keep_bad_format(0);
      "keep_bad_then_plain_format": test_keep_bad_format(1);
      "image_gc_pressure": test_image_gc_pressure();
      "image_program_fail": test_image_program_fail();
      "image_erase_fail": test_image_erase_fail();
      "register_statistics": test_register_statistics();
      "register_interrupts": test_register_interrupts();
      "reset_during_gc": test_reset_during_gc();
      "reset_during_checkpoint": test_reset_during_checkpoint();
      "reset_during_rebuild": test_reset_during_rebuild();
      "rebuild_journal_at_reserve": test_rebuild_journal_at_reserve(0);
      "rebuild_journal_at_reserve_unc": test_rebuild_journal_at_reserve(1);
      "rebuild_few_erases": test_rebuild_few_erases();
      "rebuild_dirty_set_recount": test_rebuild_dirty_set_recount();
      "rebuild_image_loss": test_rebuild_image_loss();
      "rebuild_image_loss_remapped": test_rebuild_image_loss_remapped();
      "rebuild_image_loss_own_table": test_rebuild_image_loss_own_table();
      "rebuild_swaps_full_drive": test_rebuild_swaps_full_drive();
      "rebuild_swaps_few_free": test_rebuild_swaps_few_free();
      "rebuild_count_reused": test_rebuild_count_reused();
      "rebuild_reused_unreadable_finished": test_rebuild_reused_unreadable_finished();
      "rebuild_floor_lowest_pool": test_rebuild_floor_lowest_pool();
      "rebuild_journal_edge": test_rebuild_journal_edge();
      "port_duplicate_tag": test_port_duplicate_tag();
      "port_parked_miss_reserve": test_port_parked_miss_reserve();
      "port_flushes_in_flight": test_port_flushes_in_flight();
      "port_summary_sources": test_port_summary_sources();
      "format_without_reset": test_format_without_reset();
      "format_after_image_loss": test_format_after_image_loss();
      "gc_equal_watermarks": test_gc_equal_watermarks();
      "gc_pad_timeout_zero": test_gc_pad_timeout_zero();
      "rebuild_cut_during_trims": test_rebuild_cut_during_trims();
      "rebuild_trim_unreadable_slot": test_rebuild_trim_unreadable_slot();
      "gc_summary_token_unc": test_gc_summary_token_unc();
      "gc_summary_fail_at_close": test_gc_summary_fail_at_close();
      "rebuild_stamp_trim_after_reset": test_rebuild_stamp_trim_after_reset();
      "rebuild_lost_page_old_writes": test_rebuild_lost_page_old_writes();
      "rebuild_image_on_spare": test_rebuild_image_on_spare();
      "rebuild_image_spare_same_checkpoint": test_rebuild_image_spare_same_checkpoint(0);
      "rebuild_image_spare_before_root": test_rebuild_image_spare_same_checkpoint(1);
      "rebuild_trims_outside_scan": test_rebuild_trims_outside_scan();
      "rebuild_trim_unreadable_scanned": test_rebuild_trim_unreadable_scanned();
      "rebuild_swap_map_unc": test_rebuild_swap_map_unc(0);
      "rebuild_swap_map_unc_cut_before": test_rebuild_swap_map_unc(1);
      "rebuild_swap_map_unc_cut_after": test_rebuild_swap_map_unc(2);
      "format_check_tag_rule": test_format_check_tag_rule();
      "format_check_writeback": test_format_check_checkpoint(0);
      "format_check_image": test_format_check_checkpoint(1);
      "format_check_root": test_format_check_checkpoint(2);
      "format_check_programs": test_format_check_programs();
      "format_check_gc_victim": test_format_check_gc_victim();
      "format_check_keeps": test_format_check_keeps();
      "rebuild_trim_scanned_unreadable": test_rebuild_trim_scanned_unreadable();
      "rebuild_swap_map_unc_cut_before_writeback": test_rebuild_swap_map_unc_check(0);
      "rebuild_swap_map_unc_cut_after_writeback": test_rebuild_swap_map_unc_check(1);
      "rebuild_journal_near_full": test_rebuild_journal_near_full();
      "rebuild_pool_at_critical": test_rebuild_pool_at_critical();
      "rebuild_image_spare_check": test_rebuild_image_spare_check();
      "rebuild_summary_token_unc_cut": test_rebuild_summary_token_unc_cut();
      "rebuild_reused_finished_unc_check": test_rebuild_reused_finished_unc_check();
      "rebuild_image_loss_remapped_check": test_rebuild_image_loss_remapped_check();
      "rebuild_repeat_cut_check": test_rebuild_repeat_cut_check();
      "rebuild_second_cut_low_pool_check": test_rebuild_second_cut_low_pool_check();
      "rebuild_unc_map_fills_check": test_rebuild_unc_map_fills_check();
`endif
`ifdef TB_TOP_TEST_FILES
      "image_checkpoints": test_image_checkpoints();
      "map_victim_pads": test_map_victim_pads();
`endif
      "format_during_checkpoint": test_format_during_checkpoint();
      "format_programs_in_flight": test_format_programs_in_flight();
`ifdef TB_TOP_FORMAT_WAIT_TESTS
      "format_unc_mark_hang": test_format_unc_mark_hang();
      "format_wait_erase_held": test_format_wait_held(1);
      "format_wait_open_held": test_format_wait_held(0);
      "format_wait_mark_at_reserve": test_format_wait_mark_at_reserve();
      "format_wait_host_critical": test_format_wait_host_critical();
`endif
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
