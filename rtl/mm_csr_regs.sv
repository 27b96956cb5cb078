// APB register block with control, status, interrupts and statistics counters.
module mm_csr_regs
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

    // Each unit drives only the event fields it owns.
    /* verilator lint_off UNUSEDSIGNAL */
    input stat_t cmd_csr_stat,
    input stat_t xlt_csr_stat,
    input stat_t mshr_csr_stat,
    input stat_t alloc_csr_stat,
    input stat_t sched_csr_stat,
    input gc_stat_t gc_csr_stat,
    input ckpt_stat_t ckpt_csr_stat,

    input irq_event_t cmd_csr_irq,
    input irq_event_t mshr_csr_irq,
    input irq_event_t blk_csr_irq,
    input irq_event_t sched_csr_irq,
    input irq_event_t gc_csr_irq,
    /* verilator lint_on UNUSEDSIGNAL */
    input fail_stat_t fail_csr_stat,
    input logic fail_csr_irq,
    input logic dram_csr_error,

    input logic [7:0] init_done,
    input logic [MM_SB_W:0] blk_csr_free_count,
    input journal_seq_t ckpt_csr_fill,
    input logic ckpt_csr_clearing,
    input logic xlt_csr_clearing,
    output journal_seq_t csr_ckpt_reserve
);

  // REGISTER MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] ADDR_UNC_LPN = 12'h014;
  localparam logic [11:0] ADDR_FREE_COUNT = 12'h018;
  localparam logic [11:0] ADDR_CACHE_BASE = 12'h020;  // first of seven LO/HI base pairs
  localparam logic [11:0] ADDR_WB_SLOTS = 12'h058;
  localparam logic [11:0] ADDR_COLD_PAGES = 12'h05C;
  localparam logic [11:0] ADDR_PAD_TIMEOUT = 12'h060;
  localparam logic [11:0] ADDR_DIRTY_WAYS = 12'h064;
  localparam logic [11:0] ADDR_FREE_LOW = 12'h068;
  localparam logic [11:0] ADDR_FREE_CRITICAL = 12'h06C;
  localparam logic [11:0] ADDR_DIE_CAP = 12'h070;
  localparam logic [11:0] ADDR_WEAR_THRESHOLD = 12'h074;
  localparam logic [11:0] ADDR_CACHE_LIMIT = 12'h078;
  localparam logic [11:0] ADDR_BAD_TABLE_BASE_LO = 12'h080;
  localparam logic [11:0] ADDR_BAD_TABLE_BASE_HI = 12'h084;
  localparam logic [11:0] ADDR_BAD_TABLE_COUNT = 12'h08C;
  localparam logic [11:0] ADDR_JOURNAL_SIZE = 12'h090;
  localparam logic [11:0] ADDR_JOURNAL_HIGH = 12'h094;
  localparam logic [11:0] ADDR_CKPT_CLOSES = 12'h098;
  localparam logic [11:0] ADDR_REBUILD = 12'h09C;
  localparam logic [11:0] ADDR_REBUILD_RESULT = 12'h0A0;
  localparam logic [11:0] ADDR_REBUILD_BASE_LO = 12'h0A4;
  localparam logic [11:0] ADDR_REBUILD_BASE_HI = 12'h0A8;
  localparam logic [11:0] ADDR_SPARE_LIMIT = 12'h088;

  localparam logic [31:0] BLOCK_ID = 32'h4D4D_0001;
  localparam int unsigned BASES = 7;
  localparam int unsigned IRQS = 12;

  // Interrupt bits
  localparam int unsigned IRQ_POOL_EMPTY = 0;
  localparam int unsigned IRQ_READ_UNC = 1;
  localparam int unsigned IRQ_MAP_UNC = 2;
  localparam int unsigned IRQ_PROGRAM_FAIL = 3;
  localparam int unsigned IRQ_ERASE_FAIL = 4;
  localparam int unsigned IRQ_SPARES_OUT = 5;
  localparam int unsigned IRQ_JOURNAL_FULL = 6;
  localparam int unsigned IRQ_REBUILD_DONE = 7;
  localparam int unsigned IRQ_REBUILD_ERROR = 8;
  localparam int unsigned IRQ_RETIRED = 9;
  localparam int unsigned IRQ_MAP_LOST = 10;
  localparam int unsigned IRQ_DRAM_ERROR = 11;

  logic awake_q;
  logic prepare;
  logic write;
  logic [31:0] read_value;
  logic read_hit;
  logic read_only;
  logic [11:0] offset;
  logic stats_read_hit;
  logic stats_read_only;
  logic [31:0] stats_read_value;
  logic access_hit;
  logic access_error;

  logic enable_q;
  logic format_keep_q;
  logic format_busy_q;
  logic format_done_q;
  logic gtd_formatted_q;
  logic blk_formatted_q;
  logic format_wait_q;
  logic format_start;
  logic format_release;
  logic format_finish;
  logic [MM_DRAM_ADDR_W-1:0] rebuild_base_q;

  logic [IRQS-1:0] irq_status_q;
  logic [IRQS-1:0] irq_enable_q;
  logic [IRQS-1:0] irq_events;
  logic [31:0] unc_lpn_q;
  logic rebuild_busy_q;
  logic rebuild_finished;

  logic [MM_DRAM_ADDR_W-1:0] base_q[BASES];
  logic [MM_WB_SLOT_W-1:0] wb_slots_q;
  logic [MM_PAGE_COUNT_W-1:0] cold_pages_q;
  logic [15:0] pad_timeout_q;
  logic [4:0] dirty_ways_q;
  logic [MM_SB_W:0] free_low_q;
  logic [MM_SB_W:0] free_critical_q;
  logic [3:0] die_cap_q;
  logic [4:0] cache_ways_q;
  logic [4:0] cache_set_bits_q;
  logic [15:0] wear_threshold_q;
  logic [MM_JOURNAL_SIZE_W-1:0] journal_size_q;
  journal_seq_t journal_high_q;
  logic [15:0] ckpt_closes_q;
  logic [MM_PBLOCK_W-1:0] spare_limit_q;

  logic [MM_DRAM_ADDR_W-1:0] bad_table_base_q;
  bad_count_t bad_table_count_q;
  localparam int unsigned SET_W = $clog2(CACHE_SLOTS / MM_CACHE_WAYS);
  localparam int unsigned RESERVE_EXTRA = 256 + MM_JOURNAL_REBUILD_ROOM;  // besides one per way
  localparam int unsigned ROOM_EXTRA = 256;  // records past the reserve
  localparam int unsigned RESET_RESERVE = CACHE_SLOTS + RESERVE_EXTRA;
  localparam int unsigned RESET_SIZE = 32'h20_0000;
  localparam int unsigned RESET_HIGH = 65024;  // record count less the reserve at full size

  journal_seq_t written_ways;
  journal_seq_t reserve_q;
  logic [MM_JOURNAL_SIZE_W-1:0] size_floor_q;
  logic [MM_JOURNAL_SIZE_W-1:0] size_use_q;
  journal_seq_t high_use_q;
  journal_seq_t high_ceiling;


  // An access phase held across a reset waits out the first cycle after it, so the response is
  // also prepared in that wait cycle, and a write takes effect only in the cycle that completes.
  assign prepare = s_apb_psel && (!s_apb_penable || !awake_q);
  assign write   = s_apb_psel && s_apb_penable && s_apb_pwrite && awake_q;
  assign offset  = s_apb_paddr;

  // READ DECODE
  always_comb begin
    read_hit   = 1'b1;
    read_value = '0;
    case (offset)
      ADDR_ID: read_value = BLOCK_ID;
      ADDR_CTRL: read_value = 32'(enable_q);
      ADDR_STATUS:
      read_value = 32'({
        rebuild_csr_done, rebuild_csr_busy, csr_all_ready, format_done_q, format_busy_q, &init_done
      });
      ADDR_IRQ_STATUS: read_value = 32'(irq_status_q);
      ADDR_IRQ_ENABLE: read_value = 32'(irq_enable_q);
      ADDR_UNC_LPN: read_value = unc_lpn_q;
      ADDR_FREE_COUNT: read_value = 32'(blk_csr_free_count);
      ADDR_WB_SLOTS: read_value = 32'(wb_slots_q);
      ADDR_COLD_PAGES: read_value = 32'(cold_pages_q);
      ADDR_PAD_TIMEOUT: read_value = 32'(pad_timeout_q);
      ADDR_DIRTY_WAYS: read_value = 32'(dirty_ways_q);
      ADDR_FREE_LOW: read_value = 32'(free_low_q);
      ADDR_FREE_CRITICAL: read_value = 32'(free_critical_q);
      ADDR_DIE_CAP: read_value = 32'(die_cap_q);
      ADDR_WEAR_THRESHOLD: read_value = 32'(wear_threshold_q);
      ADDR_CACHE_LIMIT: read_value = {19'd0, cache_set_bits_q, 3'd0, cache_ways_q};
      ADDR_BAD_TABLE_BASE_LO: read_value = bad_table_base_q[31:0];
      ADDR_BAD_TABLE_BASE_HI: read_value = 32'(bad_table_base_q[MM_DRAM_ADDR_W-1:32]);
      ADDR_BAD_TABLE_COUNT: read_value = 32'(bad_table_count_q);
      ADDR_JOURNAL_SIZE: read_value = 32'(size_use_q);
      ADDR_JOURNAL_HIGH: read_value = 32'(high_use_q);
      ADDR_CKPT_CLOSES: read_value = 32'(ckpt_closes_q);
      ADDR_REBUILD: read_value = '0;
      ADDR_REBUILD_RESULT: read_value = 32'(rebuild_csr_result);
      ADDR_REBUILD_BASE_LO: read_value = rebuild_base_q[31:0];
      ADDR_REBUILD_BASE_HI: read_value = 32'(rebuild_base_q[MM_DRAM_ADDR_W-1:32]);
      ADDR_SPARE_LIMIT: read_value = 32'(spare_limit_q);
      default: begin
        read_hit = 1'b0;
        for (int base = 0; base < BASES; base++) begin
          if (offset == ADDR_CACHE_BASE + 12'(base * 8)) begin
            read_hit   = 1'b1;
            read_value = base_q[base][31:0];
          end
          if (offset == ADDR_CACHE_BASE + 12'(base * 8 + 4)) begin
            read_hit   = 1'b1;
            read_value = 32'(base_q[base][MM_DRAM_ADDR_W-1:32]);
          end
        end
      end
    endcase
  end

  assign read_only = offset == ADDR_ID || offset == ADDR_STATUS || offset == ADDR_UNC_LPN ||
      offset == ADDR_FREE_COUNT || offset == ADDR_REBUILD_RESULT;

  // RESPONSE
  // Prepared a cycle ahead, so that the access phase completes without a wait state
  assign access_hit = read_hit || stats_read_hit;
  assign access_error = !access_hit || (s_apb_pwrite && (read_only || stats_read_only));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_apb_prdata  <= '0;
      s_apb_pslverr <= 1'b0;
    end else if (prepare) begin
      s_apb_prdata  <= read_hit ? read_value : stats_read_value;
      s_apb_pslverr <= access_error;
    end
  end

  // No transfer completes while the block is in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign s_apb_pready = awake_q;

  // CONTROL AND FORMAT
  assign format_start = write && offset == ADDR_CTRL && s_apb_pwdata[1] && !format_busy_q &&
      !rebuild_csr_busy;
  // The request reaches the units only once GC has finished the victim it holds, which can take an
  // erase time after CTRL.enable is cleared, and once mm_alloc and mm_ckpt have no program,
  // write-back or superblock take left. Format busy is set from the write.
  assign format_release = format_wait_q && gc_csr_idle && ckpt_csr_settled && alloc_csr_settled;
  // The journal clear of mm_ckpt and the tag sweep of mm_xlt start two cycles after the request,
  // long before either table is written, so format done also waits for them. A rebuild started at
  // format done then never reads a journal that is still being cleared. mm_alloc and mm_gc clear
  // in a single cycle and need no wait.
  assign format_finish = format_busy_q && (gtd_formatted_q || gtd_csr_format_done) &&
      (blk_formatted_q || blk_csr_format_done) && !ckpt_csr_clearing && !xlt_csr_clearing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      format_keep_q <= 1'b0;
      format_busy_q <= 1'b0;
      format_wait_q <= 1'b0;
      format_done_q <= 1'b0;
      gtd_formatted_q <= 1'b0;
      blk_formatted_q <= 1'b0;
      csr_gtd_format <= 1'b0;
      csr_blk_format <= 1'b0;
    end else begin
      if (write && offset == ADDR_CTRL) begin
        enable_q <= s_apb_pwdata[0];
      end
      csr_gtd_format <= format_release;
      csr_blk_format <= format_release;
      if (format_start) begin
        format_keep_q   <= s_apb_pwdata[2];
        format_busy_q   <= 1'b1;
        format_wait_q   <= 1'b1;
        gtd_formatted_q <= 1'b0;
        blk_formatted_q <= 1'b0;
      end else if (format_release) begin
        format_wait_q <= 1'b0;
      end else if (format_finish) begin
        format_busy_q <= 1'b0;
        format_done_q <= 1'b1;
      end else begin
        gtd_formatted_q <= gtd_formatted_q || gtd_csr_format_done;
        blk_formatted_q <= blk_formatted_q || blk_csr_format_done;
      end
    end
  end

  assign csr_gc_format_busy = format_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_all_ready <= 1'b0;
    end else begin
      csr_all_ready <= (&init_done) && enable_q && !format_busy_q && !rebuild_csr_busy;
    end
  end

  // REBUILD
  // A start before the sweeps are done would lose the format requests of the rebuild, so it is
  // ignored like a start during a format or with commands enabled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rebuild_start <= 1'b0;
    end else begin
      csr_rebuild_start <= write && offset == ADDR_REBUILD && s_apb_pwdata[0] && !enable_q &&
          !format_busy_q && (&init_done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_base_q <= '0;
    end else if (write && offset == ADDR_REBUILD_BASE_LO) begin
      rebuild_base_q[31:0] <= s_apb_pwdata;
    end else if (write && offset == ADDR_REBUILD_BASE_HI) begin
      rebuild_base_q[MM_DRAM_ADDR_W-1:32] <= s_apb_pwdata[MM_DRAM_ADDR_W-33:0];
    end
  end

  assign csr_rebuild_base = rebuild_base_q;

  // FACTORY BAD-BLOCK TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_table_base_q  <= '0;
      bad_table_count_q <= '0;
    end else if (write) begin
      unique case (offset)
        ADDR_BAD_TABLE_BASE_LO: bad_table_base_q[31:0] <= s_apb_pwdata;
        ADDR_BAD_TABLE_BASE_HI:
        bad_table_base_q[MM_DRAM_ADDR_W-1:32] <= s_apb_pwdata[MM_DRAM_ADDR_W-33:0];
        ADDR_BAD_TABLE_COUNT: bad_table_count_q <= s_apb_pwdata[MM_BAD_TABLE_COUNT_W-1:0];
        default: ;
      endcase
    end
  end

  assign csr_blk_bad_table_base = bad_table_base_q;
  assign csr_blk_bad_table_count = bad_table_count_q;

  // INTERRUPTS
  // An event in the cycle of a write-one-to-clear keeps its bit set.
  assign irq_events[IRQ_POOL_EMPTY] = blk_csr_irq.pool_empty;
  assign irq_events[IRQ_READ_UNC] = cmd_csr_irq.read_unc || gc_csr_irq.read_unc;
  assign irq_events[IRQ_MAP_UNC] = mshr_csr_irq.map_unc;
  assign irq_events[IRQ_PROGRAM_FAIL] = sched_csr_irq.program_fail;
  assign irq_events[IRQ_ERASE_FAIL] = sched_csr_irq.erase_fail;
  assign irq_events[IRQ_SPARES_OUT] = fail_csr_irq;
  assign irq_events[IRQ_JOURNAL_FULL] = ckpt_csr_stat.full;
  assign irq_events[IRQ_REBUILD_DONE] = rebuild_finished;
  assign irq_events[IRQ_REBUILD_ERROR] = rebuild_finished &&
      (rebuild_csr_result.error || rebuild_csr_result.image_error);
  assign irq_events[IRQ_RETIRED] = fail_csr_stat.retired;
  assign irq_events[IRQ_MAP_LOST] = gc_csr_irq.map_unc;
  assign irq_events[IRQ_DRAM_ERROR] = dram_csr_error;

  // The result is written in the cycle that busy falls
  assign rebuild_finished = rebuild_busy_q && !rebuild_csr_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      unc_lpn_q <= '0;
      rebuild_busy_q <= 1'b0;
      irq <= 1'b0;
    end else begin
      rebuild_busy_q <= rebuild_csr_busy;
      if (write && offset == ADDR_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~s_apb_pwdata[IRQS-1:0]) | irq_events;
      end else begin
        irq_status_q <= irq_status_q | irq_events;
      end
      if (write && offset == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= s_apb_pwdata[IRQS-1:0];
      end
      // A host read wins a tie with a GC read
      if (cmd_csr_irq.read_unc) begin
        unc_lpn_q <= 32'(cmd_csr_irq.read_unc_lpn);
      end else if (gc_csr_irq.read_unc) begin
        unc_lpn_q <= 32'(gc_csr_irq.read_unc_lpn);
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int base = 0; base < BASES; base++) begin
        base_q[base] <= '0;
      end
      wb_slots_q <= '0;
      cold_pages_q <= MM_PAGE_COUNT_W'(32);
      pad_timeout_q <= 16'd4096;
      dirty_ways_q <= 5'd8;
      free_low_q <= (MM_SB_W + 1)'(8);
      free_critical_q <= (MM_SB_W + 1)'(6);
      die_cap_q <= 4'd2;
      wear_threshold_q <= 16'd64;
      cache_ways_q <= 5'd16;
      cache_set_bits_q <= 5'd31;
      journal_size_q <= MM_JOURNAL_SIZE_W'(RESET_SIZE);
      journal_high_q <= journal_seq_t'(RESET_HIGH);
      ckpt_closes_q <= 16'd16;
      spare_limit_q <= MM_NO_SPARE;
    end else if (write) begin
      for (int base = 0; base < BASES; base++) begin
        if (offset == ADDR_CACHE_BASE + 12'(base * 8)) begin
          base_q[base][31:0] <= s_apb_pwdata;
        end
        if (offset == ADDR_CACHE_BASE + 12'(base * 8 + 4)) begin
          base_q[base][MM_DRAM_ADDR_W-1:32] <= s_apb_pwdata[MM_DRAM_ADDR_W-33:0];
        end
      end
      case (offset)
        ADDR_WB_SLOTS: wb_slots_q <= s_apb_pwdata[MM_WB_SLOT_W-1:0];
        ADDR_COLD_PAGES: cold_pages_q <= s_apb_pwdata[MM_PAGE_COUNT_W-1:0];
        ADDR_PAD_TIMEOUT: pad_timeout_q <= s_apb_pwdata[15:0];
        ADDR_DIRTY_WAYS: dirty_ways_q <= s_apb_pwdata[4:0];
        ADDR_FREE_LOW: free_low_q <= s_apb_pwdata[MM_SB_W:0];
        ADDR_FREE_CRITICAL: free_critical_q <= s_apb_pwdata[MM_SB_W:0];
        ADDR_DIE_CAP: die_cap_q <= s_apb_pwdata[3:0];
        ADDR_WEAR_THRESHOLD: wear_threshold_q <= s_apb_pwdata[15:0];
        ADDR_JOURNAL_SIZE: journal_size_q <= {s_apb_pwdata[MM_JOURNAL_SIZE_W-1:5], 5'd0};
        ADDR_JOURNAL_HIGH: journal_high_q <= s_apb_pwdata[MM_JOURNAL_SEQ_W-1:0];
        ADDR_CKPT_CLOSES: ckpt_closes_q <= s_apb_pwdata[15:0] == '0 ? 16'd1 : s_apb_pwdata[15:0];
        ADDR_CACHE_LIMIT: begin
          cache_ways_q <= s_apb_pwdata[4:0];
          cache_set_bits_q <= s_apb_pwdata[12:8];
        end
        ADDR_SPARE_LIMIT: spare_limit_q <= s_apb_pwdata[MM_PBLOCK_W-1:0];
        default: ;
      endcase
    end
  end

  // JOURNAL ROOM
  // The reserve is one record per map-cache way in use plus a fixed allowance. The journal in use
  // holds at least the reserve plus ROOM_EXTRA records, and JOURNAL_HIGH in use leaves the reserve
  // free. The registers keep what was written, and the values in use are what a read returns.
  function automatic journal_seq_t ways_in_use(logic [4:0] ways, logic [4:0] set_bits);
    logic [4:0] used;
    logic [4:0] shift;
    used  = (ways == '0 || ways > 5'(MM_CACHE_WAYS)) ? 5'(MM_CACHE_WAYS) : ways;
    shift = 32'(set_bits) > SET_W ? 5'(SET_W) : set_bits;
    return journal_seq_t'(used) << shift;
  endfunction

  assign written_ways = ways_in_use(s_apb_pwdata[4:0], s_apb_pwdata[12:8]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= journal_seq_t'(RESET_RESERVE);
      size_floor_q <= MM_JOURNAL_SIZE_W'((RESET_RESERVE + ROOM_EXTRA + 1) / 2 * 32);
    end else if (write && offset == ADDR_CACHE_LIMIT) begin
      reserve_q <= written_ways + journal_seq_t'(RESERVE_EXTRA);
      size_floor_q <= MM_JOURNAL_SIZE_W'(((32'(written_ways) + RESERVE_EXTRA + ROOM_EXTRA + 1) >>
          1) << 5);
    end
  end

  // The values in use follow a write one cycle later. This is a quasi-static path of a few adds
  // and compares, and it may be timed as a two-cycle path.
  always_comb begin
    logic [MM_JOURNAL_SIZE_W-1:0] size_use;
    size_use = journal_size_q < size_floor_q ? size_floor_q : journal_size_q;
    high_ceiling = journal_seq_t'(size_use >> 4) - reserve_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_use_q <= MM_JOURNAL_SIZE_W'(RESET_SIZE);
      high_use_q <= journal_seq_t'(RESET_HIGH);
    end else begin
      size_use_q <= journal_size_q < size_floor_q ? size_floor_q : journal_size_q;
      high_use_q <= journal_high_q > high_ceiling ? high_ceiling : journal_high_q;
    end
  end

  assign csr_ckpt_reserve = reserve_q;

  always_comb begin
    cfg = '0;
    cfg.enable = enable_q;
    cfg.cache_base = base_q[0];
    cfg.dir_base = base_q[1];
    cfg.blk_base = base_q[2];
    cfg.summary_base = base_q[3];
    cfg.gc_base = base_q[4];
    cfg.journal_base = base_q[5];
    cfg.wb_base = base_q[6];
    cfg.wb_slots = wb_slots_q;
    cfg.cold_pages = cold_pages_q;
    cfg.pad_timeout = pad_timeout_q;
    cfg.dirty_ways = dirty_ways_q;
    cfg.free_low = free_low_q;
    cfg.free_critical = free_critical_q;
    cfg.die_cap = die_cap_q;
    cfg.wear_threshold = wear_threshold_q;
    cfg.cache_ways = cache_ways_q;
    cfg.cache_set_bits = cache_set_bits_q;
    cfg.journal_size = size_use_q;
    cfg.journal_high = high_use_q;
    cfg.ckpt_closes = ckpt_closes_q;
    cfg.spare_limit = spare_limit_q;
    cfg.format_keep = format_keep_q;
  end

  // STATISTICS
  mm_csr_stats u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .write         (write),
      .offset        (offset),
      .write_data    (s_apb_pwdata[1:0]),
      .read_hit      (stats_read_hit),
      .read_only     (stats_read_only),
      .read_value    (stats_read_value),
      .cmd_csr_stat  (cmd_csr_stat),
      .xlt_csr_stat  (xlt_csr_stat),
      .mshr_csr_stat (mshr_csr_stat),
      .alloc_csr_stat(alloc_csr_stat),
      .sched_csr_stat(sched_csr_stat),
      .gc_csr_stat   (gc_csr_stat),
      .ckpt_csr_stat (ckpt_csr_stat),
      .fail_csr_stat (fail_csr_stat),
      .cmd_csr_irq   (cmd_csr_irq),
      .mshr_csr_irq  (mshr_csr_irq),
      .gc_csr_irq    (gc_csr_irq),
      .ckpt_csr_fill (ckpt_csr_fill)
  );

endmodule
