// Unit testbench of the map cache (mm_xlt with mm_mshr) against a reference map.
module tb_xlt_mshr
  import mm_pkg::*;
#(
    parameter int unsigned CACHE_SLOTS = 1024
);

  localparam int unsigned SETS = CACHE_SLOTS / MM_CACHE_WAYS;
  localparam int unsigned SET_W = mm_log2(SETS);
  localparam int unsigned LOGICAL_PAGES = 1 << 24;
  localparam int unsigned MAP_PAGES = LOGICAL_PAGES / MM_ENTRIES_PER_MAP_PAGE;
  localparam logic [39:0] CACHE_BASE = 40'h10_0000_0000;
  localparam int unsigned LINES_PER_SLOT = 512;
  localparam int unsigned ALLOWED_MAX = 12;
  localparam int unsigned CMD_CREDITS = MM_XLT_CREDITS_CMD;
  localparam int unsigned ALLOC_CREDITS = MM_XLT_CREDITS_ALLOC;
  localparam int unsigned GC_CREDITS = MM_XLT_CREDITS_GC;
  localparam int unsigned EPOCH_DELAY = 6;  // cycles from a finished read to its epoch pulse

  // CLOCK, RESET, SETTINGS
  logic        clk;
  logic        rst_n;
  cfg_t        cfg;
  int unsigned cycle = 0;
  int unsigned errors;
  string       test_name;
  int unsigned seed;
  int unsigned cycles_limit;
  int unsigned reset_at;
  int unsigned working_pages;
  int unsigned dram_read_latency;
  int unsigned dram_write_latency;
  int unsigned ready_percent;
  int unsigned overtake;
  int unsigned slow_next_read;
  int unsigned late_reads;  // reads still to be served late, just before their data returns
  int unsigned hold_next_write;  // response delay of the next map-entry write
  int unsigned gtd_delay;
  int unsigned flash_delay;
  int unsigned wb_delay;
  int unsigned wb_ready_percent;
  int unsigned update_percent;
  int unsigned dirty_threshold;
  int unsigned gc_percent;
  int unsigned epoch_period;
  int unsigned way_limit;
  int unsigned set_bits;
  bit          flash_hold;  // no map-page read completes while set

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic cmd_xlt_req_valid, cmd_xlt_req_ready;
  xlt_req_t cmd_xlt_req;
  logic alloc_xlt_req_valid, alloc_xlt_req_ready;
  xlt_req_t alloc_xlt_req;
  logic gc_xlt_req_valid, gc_xlt_req_ready;
  xlt_req_t gc_xlt_req;
  epoch_t blk_epoch;
  epoch_event_t xlt_blk_epoch_inc;
  epoch_event_t [1:0] mshr_blk_epoch_dec;
  logic xlt_cmd_rsp_valid, xlt_alloc_rsp_valid, xlt_gc_rsp_valid;
  xlt_rsp_t xlt_cmd_rsp, xlt_alloc_rsp, xlt_gc_rsp;
  logic cmd_xlt_wbdone_valid;
  wb_slot_t cmd_xlt_wbdone_slot;
  logic alloc_xlt_release_valid, alloc_xlt_release_ready;
  wb_release_t alloc_xlt_release;
  logic xlt_cmd_release_valid, xlt_cmd_release_ready;
  wb_slot_t xlt_cmd_release_slot;
  logic xlt_blk_delta_valid;
  blk_delta_t xlt_blk_delta;
  logic blk_xlt_delta_afull;
  logic xlt_dram_ar_valid, xlt_dram_ar_ready, dram_xlt_r_valid;
  dram_a_t xlt_dram_ar;
  dram_r_t dram_xlt_r;
  logic xlt_dram_aw_valid, xlt_dram_aw_ready, xlt_dram_w_valid, xlt_dram_w_ready;
  dram_a_t xlt_dram_aw;
  dram_w_t xlt_dram_w;
  logic dram_xlt_b_valid;
  dram_b_t dram_xlt_b;
  logic mshr_dram_ar_valid, mshr_dram_ar_ready, dram_mshr_r_valid;
  dram_a_t mshr_dram_ar;
  dram_r_t dram_mshr_r;
  logic mshr_dram_aw_valid, mshr_dram_aw_ready, mshr_dram_w_valid, mshr_dram_w_ready;
  dram_a_t mshr_dram_aw;
  dram_w_t mshr_dram_w;
  logic dram_mshr_b_valid;
  dram_b_t dram_mshr_b;
  logic mshr_xlt_op_valid, mshr_xlt_op_ready;
  mshr_op_t mshr_xlt_op;
  logic [MM_MISS_W:0] mshr_xlt_free_count;
  miss_id_t mshr_xlt_free_id;
  logic mshr_xlt_init_done, mshr_xlt_sweep_only, xlt_mshr_free_pop;
  logic xlt_mshr_miss_valid;
  xlt_miss_t xlt_mshr_miss;
  logic xlt_mshr_wb_valid;
  map_wb_t xlt_mshr_wb;
  logic xlt_mshr_unpark_valid;
  cslot_t xlt_mshr_unpark;
  logic xlt_mshr_fill_ack;
  logic xlt_mshr_sweep_valid;
  map_sweep_t xlt_mshr_sweep;
  logic ckpt_mshr_flush_valid, ckpt_mshr_flush_ready, mshr_ckpt_flush_done_valid;
  logic ckpt_mshr_reserve;
  logic unused_mshr_gtd_lost_valid;  // no rebuild in this bench
  gc_map_lost_t unused_mshr_gtd_lost;
  version_t xlt_version;
  version_t unc_floor[$];  // version counter when each failed read was answered, in order
  logic mshr_ckpt_event_valid, mshr_ckpt_event_ready, ckpt_mshr_event_ack;
  journal_event_t mshr_ckpt_event;
  fence_t xlt_mshr_ring_head, xlt_mshr_ring_tail;
  logic mshr_gtd_lookup_valid, mshr_gtd_lookup_ready;
  gtd_lookup_t mshr_gtd_lookup;
  logic gtd_mshr_loc_valid;
  gtd_loc_t gtd_mshr_loc;
  logic mshr_sched_read_valid, mshr_sched_read_ready;
  flash_read_t mshr_sched_read;
  logic sched_mshr_read_done_valid;
  flash_read_done_t sched_mshr_read_done;
  logic mshr_alloc_wb_valid, mshr_alloc_wb_ready;
  map_wb_t mshr_alloc_wb;
  logic gtd_mshr_wb_done_valid;
  map_wb_done_t gtd_mshr_wb_done;
  stat_t xlt_csr_stat, mshr_csr_stat;
  irq_event_t mshr_csr_irq;
  logic xlt_csr_init_done, mshr_csr_init_done;

  mm_xlt #(
      .CACHE_SLOTS  (CACHE_SLOTS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_xlt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .cmd_xlt_req_valid      (cmd_xlt_req_valid),
      .cmd_xlt_req_ready      (cmd_xlt_req_ready),
      .cmd_xlt_req            (cmd_xlt_req),
      .alloc_xlt_req_valid    (alloc_xlt_req_valid),
      .alloc_xlt_req_ready    (alloc_xlt_req_ready),
      .alloc_xlt_req          (alloc_xlt_req),
      .gc_xlt_req_valid       (gc_xlt_req_valid),
      .gc_xlt_req_ready       (gc_xlt_req_ready),
      .gc_xlt_req             (gc_xlt_req),
      .xlt_cmd_rsp_valid      (xlt_cmd_rsp_valid),
      .xlt_cmd_rsp            (xlt_cmd_rsp),
      .xlt_alloc_rsp_valid    (xlt_alloc_rsp_valid),
      .xlt_alloc_rsp          (xlt_alloc_rsp),
      .xlt_gc_rsp_valid       (xlt_gc_rsp_valid),
      .xlt_gc_rsp             (xlt_gc_rsp),
      .cmd_xlt_wbdone_valid   (cmd_xlt_wbdone_valid),
      .cmd_xlt_wbdone_slot    (cmd_xlt_wbdone_slot),
      .alloc_xlt_release_valid(alloc_xlt_release_valid),
      .alloc_xlt_release_ready(alloc_xlt_release_ready),
      .alloc_xlt_release      (alloc_xlt_release),
      .xlt_cmd_release_valid  (xlt_cmd_release_valid),
      .xlt_cmd_release_ready  (xlt_cmd_release_ready),
      .xlt_cmd_release_slot   (xlt_cmd_release_slot),
      .xlt_blk_delta_valid    (xlt_blk_delta_valid),
      .xlt_blk_delta          (xlt_blk_delta),
      .blk_xlt_delta_afull    (blk_xlt_delta_afull),
      .blk_epoch              (blk_epoch),
      .xlt_blk_epoch_inc      (xlt_blk_epoch_inc),
      .xlt_dram_ar_valid      (xlt_dram_ar_valid),
      .xlt_dram_ar_ready      (xlt_dram_ar_ready),
      .xlt_dram_ar            (xlt_dram_ar),
      .dram_xlt_r_valid       (dram_xlt_r_valid),
      .dram_xlt_r             (dram_xlt_r),
      .xlt_dram_aw_valid      (xlt_dram_aw_valid),
      .xlt_dram_aw_ready      (xlt_dram_aw_ready),
      .xlt_dram_aw            (xlt_dram_aw),
      .xlt_dram_w_valid       (xlt_dram_w_valid),
      .xlt_dram_w_ready       (xlt_dram_w_ready),
      .xlt_dram_w             (xlt_dram_w),
      .dram_xlt_b_valid       (dram_xlt_b_valid),
      .dram_xlt_b             (dram_xlt_b),
      .mshr_xlt_op_valid      (mshr_xlt_op_valid),
      .mshr_xlt_op_ready      (mshr_xlt_op_ready),
      .mshr_xlt_op            (mshr_xlt_op),
      .mshr_xlt_free_count    (mshr_xlt_free_count),
      .mshr_xlt_free_id       (mshr_xlt_free_id),
      .mshr_xlt_init_done     (mshr_xlt_init_done),
      .mshr_xlt_sweep_only    (mshr_xlt_sweep_only),
      .xlt_mshr_free_pop      (xlt_mshr_free_pop),
      .xlt_mshr_miss_valid    (xlt_mshr_miss_valid),
      .xlt_mshr_miss          (xlt_mshr_miss),
      .xlt_mshr_wb_valid      (xlt_mshr_wb_valid),
      .xlt_mshr_wb            (xlt_mshr_wb),
      .xlt_mshr_unpark_valid  (xlt_mshr_unpark_valid),
      .xlt_mshr_unpark        (xlt_mshr_unpark),
      .xlt_mshr_fill_ack      (xlt_mshr_fill_ack),
      .xlt_mshr_sweep_valid   (xlt_mshr_sweep_valid),
      .xlt_mshr_sweep         (xlt_mshr_sweep),
      .xlt_mshr_ring_head     (xlt_mshr_ring_head),
      .xlt_mshr_ring_tail     (xlt_mshr_ring_tail),
      .xlt_csr_stat           (xlt_csr_stat),
      .xlt_csr_init_done      (xlt_csr_init_done),
      .csr_xlt_format         (1'b0),
      .xlt_csr_clearing       (),
      .rebuild_xlt_version_set(1'b0),
      .rebuild_xlt_version    ('0),
      .rebuild_xlt_wb_versions(1'b0),
      .xlt_ckpt_version       (xlt_version)
  );

  mm_mshr #(
      .CACHE_SLOTS(CACHE_SLOTS)
  ) u_mshr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .mshr_xlt_op_valid         (mshr_xlt_op_valid),
      .mshr_xlt_op_ready         (mshr_xlt_op_ready),
      .mshr_xlt_op               (mshr_xlt_op),
      .mshr_xlt_free_count       (mshr_xlt_free_count),
      .mshr_xlt_free_id          (mshr_xlt_free_id),
      .mshr_xlt_init_done        (mshr_xlt_init_done),
      .mshr_xlt_sweep_only       (mshr_xlt_sweep_only),
      .xlt_mshr_free_pop         (xlt_mshr_free_pop),
      .xlt_mshr_miss_valid       (xlt_mshr_miss_valid),
      .xlt_mshr_miss             (xlt_mshr_miss),
      .xlt_mshr_wb_valid         (xlt_mshr_wb_valid),
      .xlt_mshr_wb               (xlt_mshr_wb),
      .xlt_mshr_unpark_valid     (xlt_mshr_unpark_valid),
      .xlt_mshr_unpark           (xlt_mshr_unpark),
      .xlt_mshr_fill_ack         (xlt_mshr_fill_ack),
      .xlt_mshr_sweep_valid      (xlt_mshr_sweep_valid),
      .xlt_mshr_sweep            (xlt_mshr_sweep),
      .ckpt_mshr_flush_valid     (ckpt_mshr_flush_valid),
      .ckpt_mshr_flush_ready     (ckpt_mshr_flush_ready),
      .mshr_ckpt_flush_done_valid(mshr_ckpt_flush_done_valid),
      .ckpt_mshr_reserve         (ckpt_mshr_reserve),
      .rebuild_mshr_hold         (1'b0),
      .mshr_gtd_lost_valid       (unused_mshr_gtd_lost_valid),
      .mshr_gtd_lost_ready       (1'b0),
      .mshr_gtd_lost             (unused_mshr_gtd_lost),
      .gtd_mshr_lost_done_valid  (1'b0),
      .xlt_mshr_version          (xlt_version),
      .mshr_ckpt_event_valid     (mshr_ckpt_event_valid),
      .mshr_ckpt_event_ready     (mshr_ckpt_event_ready),
      .mshr_ckpt_event           (mshr_ckpt_event),
      .ckpt_mshr_event_ack       (ckpt_mshr_event_ack),
      .xlt_mshr_ring_head        (xlt_mshr_ring_head),
      .xlt_mshr_ring_tail        (xlt_mshr_ring_tail),
      .mshr_gtd_lookup_valid     (mshr_gtd_lookup_valid),
      .mshr_gtd_lookup_ready     (mshr_gtd_lookup_ready),
      .mshr_gtd_lookup           (mshr_gtd_lookup),
      .gtd_mshr_loc_valid        (gtd_mshr_loc_valid),
      .gtd_mshr_loc              (gtd_mshr_loc),
      .mshr_sched_read_valid     (mshr_sched_read_valid),
      .mshr_sched_read_ready     (mshr_sched_read_ready),
      .mshr_sched_read           (mshr_sched_read),
      .sched_mshr_read_done_valid(sched_mshr_read_done_valid),
      .sched_mshr_read_done      (sched_mshr_read_done),
      .mshr_alloc_wb_valid       (mshr_alloc_wb_valid),
      .mshr_alloc_wb_ready       (mshr_alloc_wb_ready),
      .mshr_alloc_wb             (mshr_alloc_wb),
      .gtd_mshr_wb_done_valid    (gtd_mshr_wb_done_valid),
      .gtd_mshr_wb_done          (gtd_mshr_wb_done),
      .mshr_blk_epoch_dec        (mshr_blk_epoch_dec),
      .mshr_dram_ar_valid        (mshr_dram_ar_valid),
      .mshr_dram_ar_ready        (mshr_dram_ar_ready),
      .mshr_dram_ar              (mshr_dram_ar),
      .dram_mshr_r_valid         (dram_mshr_r_valid),
      .dram_mshr_r               (dram_mshr_r),
      .mshr_dram_aw_valid        (mshr_dram_aw_valid),
      .mshr_dram_aw_ready        (mshr_dram_aw_ready),
      .mshr_dram_aw              (mshr_dram_aw),
      .mshr_dram_w_valid         (mshr_dram_w_valid),
      .mshr_dram_w_ready         (mshr_dram_w_ready),
      .mshr_dram_w               (mshr_dram_w),
      .dram_mshr_b_valid         (dram_mshr_b_valid),
      .dram_mshr_b               (dram_mshr_b),
      .mshr_csr_stat             (mshr_csr_stat),
      .mshr_csr_irq              (mshr_csr_irq),
      .mshr_csr_init_done        (mshr_csr_init_done)
  );

  // ---------------------------------------------------------------------------------------------
  // DRAM MODEL
  // A read samples memory at a random service time between its address and its data, and a write
  // becomes visible when its response is sent, as an AXI slave may do.
  typedef struct {
    int unsigned id;
    longint unsigned line;
    int unsigned service;
    int unsigned deliver;
    bit sampled;
    logic [255:0] data;
  } dram_read_t;

  typedef struct {
    int unsigned id;
    longint unsigned line;
    int unsigned beats;
  } dram_burst_t;

  typedef struct {
    int unsigned id;
    int unsigned perform;
    longint unsigned line[$];
    logic [255:0] data[$];
    logic [31:0] strb[$];
  } dram_write_t;

  logic [255:0] dram_lines[longint unsigned];
  dram_read_t xlt_reads[$];
  dram_burst_t xlt_bursts[$];
  dram_burst_t mshr_bursts[$];
  dram_w_t xlt_beats[$];
  dram_w_t mshr_beats[$];
  dram_write_t xlt_writes[$];
  dram_write_t mshr_writes[$];
  int unsigned xlt_reads_served;

  function automatic logic [255:0] dram_peek(longint unsigned line);
    if (dram_lines.exists(line)) return dram_lines[line];
    return {8{32'hDEAD_BEEF}};
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Collect the W beats of the oldest burst once they have all arrived
  task automatic dram_collect(ref dram_burst_t bursts[$], ref dram_w_t beats[$],
                              ref dram_write_t writes[$], input int unsigned latency,
                              input bit holdable);
    dram_write_t write;
    if (bursts.size() == 0 || beats.size() < bursts[0].beats) return;
    write.id      = bursts[0].id;
    write.perform = cycle + random_range(1, latency);
    if (holdable && hold_next_write != 0) begin
      write.perform   = cycle + hold_next_write;
      hold_next_write = 0;
    end
    for (int unsigned beat = 0; beat < bursts[0].beats; beat++) begin
      dram_w_t w;
      w = beats.pop_front();
      write.line.push_back(bursts[0].line + beat);
      write.data.push_back(w.data);
      write.strb.push_back(w.strb);
      if (w.last != (beat == bursts[0].beats - 1)) begin
        $error("dram: wlast on beat %0d of %0d", beat, bursts[0].beats);
      end
    end
    void'(bursts.pop_front());
    writes.push_back(write);
  endtask

  task automatic dram_perform(ref dram_write_t writes[$], output bit b_valid,
                              output int unsigned b_id);
    b_valid = 1'b0;
    b_id    = 0;
    for (int index = 0; index < writes.size(); index++) begin
      if (writes[index].perform <= cycle) begin
        for (int beat = 0; beat < writes[index].line.size(); beat++) begin
          logic [255:0] old_data;
          old_data = dram_peek(writes[index].line[beat]);
          for (int byte_index = 0; byte_index < 32; byte_index++) begin
            if (writes[index].strb[beat][byte_index]) begin
              old_data[byte_index*8+:8] = writes[index].data[beat][byte_index*8+:8];
            end
          end
          dram_lines[writes[index].line[beat]] = old_data;
        end
        b_valid = 1'b1;
        b_id    = writes[index].id;
        writes.delete(index);
        return;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      xlt_reads.delete();
      xlt_bursts.delete();
      mshr_bursts.delete();
      xlt_beats.delete();
      mshr_beats.delete();
      xlt_writes.delete();
      mshr_writes.delete();
      dram_xlt_r_valid   <= 1'b0;
      dram_xlt_b_valid   <= 1'b0;
      dram_mshr_b_valid  <= 1'b0;
      xlt_dram_ar_ready  <= 1'b0;
      xlt_dram_aw_ready  <= 1'b0;
      xlt_dram_w_ready   <= 1'b0;
      mshr_dram_aw_ready <= 1'b0;
      mshr_dram_w_ready  <= 1'b0;
    end else begin
      bit          b_valid;
      int unsigned b_id;

      // read addresses
      if (xlt_dram_ar_valid && xlt_dram_ar_ready) begin
        dram_read_t read;
        read.id      = xlt_dram_ar.id;
        read.line    = xlt_dram_ar.addr >> 5;
        read.sampled = 1'b0;
        if (xlt_dram_ar.len != 0) $error("dram: xlt read burst of %0d", xlt_dram_ar.len + 1);
        if (late_reads != 0) begin
          read.deliver = cycle + 1500;
          read.service = read.deliver;
          late_reads--;
        end else if (slow_next_read != 0) begin
          read.service   = cycle;
          read.deliver   = cycle + slow_next_read;
          slow_next_read = 0;
        end else if (overtake != 0) begin
          read.service = cycle + random_range(0, 2);
          read.deliver = read.service + random_range(dram_read_latency, dram_read_latency * 3);
        end else if (measuring) begin
          read.service = cycle;
          read.deliver = cycle + dram_read_latency;
        end else begin
          read.deliver = cycle + random_range(dram_read_latency / 2, dram_read_latency * 3 / 2);
          read.service = random_range(cycle, read.deliver);
        end
        xlt_reads.push_back(read);
      end

      // read service and data
      dram_xlt_r_valid <= 1'b0;
      for (int index = 0; index < xlt_reads.size(); index++) begin
        if (!xlt_reads[index].sampled && xlt_reads[index].service <= cycle) begin
          xlt_reads[index].data    = dram_peek(xlt_reads[index].line);
          xlt_reads[index].sampled = 1'b1;
        end
      end
      for (int index = 0; index < xlt_reads.size(); index++) begin
        if (xlt_reads[index].sampled && xlt_reads[index].deliver <= cycle) begin
          dram_xlt_r_valid <= 1'b1;
          dram_xlt_r.id    <= MM_DRAM_LID_W'(xlt_reads[index].id);
          dram_xlt_r.data  <= xlt_reads[index].data;
          dram_xlt_r.resp  <= 2'd0;
          dram_xlt_r.last  <= 1'b1;
          xlt_reads.delete(index);
          xlt_reads_served++;
          break;
        end
      end

      // writes
      if (xlt_dram_aw_valid && xlt_dram_aw_ready) begin
        xlt_bursts.push_back('{xlt_dram_aw.id, xlt_dram_aw.addr >> 5, xlt_dram_aw.len + 1});
      end
      if (xlt_dram_w_valid && xlt_dram_w_ready) xlt_beats.push_back(xlt_dram_w);
      if (mshr_dram_aw_valid && mshr_dram_aw_ready) begin
        mshr_bursts.push_back('{mshr_dram_aw.id, mshr_dram_aw.addr >> 5, mshr_dram_aw.len + 1});
      end
      if (mshr_dram_w_valid && mshr_dram_w_ready) mshr_beats.push_back(mshr_dram_w);
      dram_collect(xlt_bursts, xlt_beats, xlt_writes, dram_write_latency, 1'b1);
      dram_collect(mshr_bursts, mshr_beats, mshr_writes, dram_write_latency, 1'b0);
      dram_perform(xlt_writes, b_valid, b_id);
      dram_xlt_b_valid <= b_valid;
      dram_xlt_b.id    <= MM_DRAM_LID_W'(b_id);
      dram_xlt_b.resp  <= 2'd0;
      dram_perform(mshr_writes, b_valid, b_id);
      dram_mshr_b_valid <= b_valid;
      dram_mshr_b.id    <= MM_DRAM_LID_W'(b_id);
      dram_mshr_b.resp  <= 2'd0;
      if (mshr_dram_ar_valid) $error("dram: mshr issued a read");

      // ready
      xlt_dram_ar_ready  <= chance(ready_percent);
      xlt_dram_aw_ready  <= chance(ready_percent);
      xlt_dram_w_ready   <= chance(ready_percent);
      mshr_dram_aw_ready <= chance(ready_percent);
      mshr_dram_w_ready  <= chance(ready_percent);
    end
  end

  assign mshr_dram_ar_ready = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // FLASH, DIRECTORY AND ALLOCATOR STUBS
  logic [31:0] flash_words[longint unsigned];  // ppa * 4096 + entry
  int unsigned directory[int unsigned];  // map page -> ppa of its newest copy
  bit unc_ppa[int unsigned];
  int unsigned next_ppa;

  typedef struct {
    int unsigned due;
    int unsigned miss;
    int unsigned mpn;
  } gtd_job_t;

  typedef struct {
    int unsigned due;
    int unsigned ctx;
    int unsigned ppa;
    longint unsigned dest;
  } flash_job_t;

  typedef struct {
    int unsigned due;
    int unsigned mpn;
    int unsigned cslot;
    int unsigned ppa;
  } wb_job_t;

  // Loads counted by the directory model, and the pulses that may take them out
  typedef struct {
    epoch_t epoch;
    int unsigned due;
  } epoch_due_t;

  epoch_t load_epoch[int unsigned];  // by miss id
  epoch_due_t load_due[$];
  int unsigned load_counted[MM_EPOCHS];
  int unsigned load_taken[MM_EPOCHS];

  gtd_job_t gtd_jobs[$];
  flash_job_t flash_jobs[$];
  wb_job_t wb_jobs[$];
  int unsigned wb_in_flight[int unsigned];  // by cache slot
  int unsigned map_unc_events;
  int unsigned writebacks_done;

  // Images below FIRST_STORED_PPA are computed from their address, later ones are stored
  localparam int unsigned FIRST_STORED_PPA = 32'h0100_0000;

  function automatic entry_t flash_entry(int unsigned ppa, int unsigned index);
    longint unsigned key;
    int unsigned mix;
    key = longint'(ppa) * 4096 + index;
    if (flash_words.exists(key)) return entry_t'(flash_words[key]);
    if (ppa >= FIRST_STORED_PPA) return MM_ENTRY_UNMAPPED;
    mix = (ppa * 32'h9E37_79B1) ^ (index * 32'h85EB_CA6B);
    mix = mix ^ (mix >> 15);
    if (mix[3:0] < 4) return MM_ENTRY_UNMAPPED;
    return entry_t'({1'b0, 31'(32'h0200_0000 + (mix & 32'h00FF_FFFF))});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gtd_jobs.delete();
      flash_jobs.delete();
      wb_jobs.delete();
      wb_in_flight.delete();
      gtd_mshr_loc_valid         <= 1'b0;
      sched_mshr_read_done_valid <= 1'b0;
      gtd_mshr_wb_done_valid     <= 1'b0;
      mshr_gtd_lookup_ready      <= 1'b0;
      mshr_sched_read_ready      <= 1'b0;
      mshr_alloc_wb_ready        <= 1'b0;
    end else begin
      // directory lookups
      if (mshr_gtd_lookup_valid && mshr_gtd_lookup_ready) begin
        gtd_jobs.push_back('{cycle + random_range(1, gtd_delay), mshr_gtd_lookup.miss,
                           mshr_gtd_lookup.mpn});
      end
      gtd_mshr_loc_valid <= 1'b0;
      if (gtd_jobs.size() != 0 && gtd_jobs[0].due <= cycle) begin
        gtd_job_t job;
        epoch_t   epoch;
        job   = gtd_jobs.pop_front();
        epoch = epoch_t'($urandom);
        gtd_mshr_loc_valid <= 1'b1;
        gtd_mshr_loc.miss <= miss_id_t'(job.miss);
        gtd_mshr_loc.ppa <= directory.exists(
            job.mpn
        ) ? ppa_t'(directory[job.mpn]) : MM_PPA_UNMAPPED;
        gtd_mshr_loc.epoch <= epoch;
        load_counted[epoch]++;
        if (directory.exists(job.mpn)) load_epoch[job.miss] = epoch;
        else load_due.push_back('{epoch: epoch, due: cycle + EPOCH_DELAY + 1});
      end

      // map-page reads, written into the DRAM slot before the status
      if (mshr_sched_read_valid && mshr_sched_read_ready) begin
        if (!mshr_sched_read.whole_page) $error("flash: map-page read without whole_page");
        if (mshr_sched_read.epoch != load_epoch[int'(mshr_sched_read.ctx)]) begin
          $error("flash: map-page read carries epoch %0d, its lookup had %0d",
                 mshr_sched_read.epoch, load_epoch[int'(mshr_sched_read.ctx)]);
          errors++;
        end
        if (way_limit != 0 && !cslot_allowed(mshr_sched_read.dest)) begin
          $error("flash: map-page load into frame %0h outside the cache limit",
                 mshr_sched_read.dest);
          errors++;
        end
        flash_jobs.push_back('{cycle + random_range(1, flash_delay), mshr_sched_read.ctx,
                             mshr_sched_read.ppa, longint'(mshr_sched_read.dest)});
      end
      sched_mshr_read_done_valid <= 1'b0;
      for (int index = 0; index < flash_jobs.size(); index++) begin
        if (flash_jobs[index].due <= cycle && !flash_hold) begin
          flash_job_t job;
          bit         bad;
          job = flash_jobs[index];
          flash_jobs.delete(index);
          bad = unc_ppa.exists(job.ppa);
          if (!bad) begin
            for (int line = 0; line < LINES_PER_SLOT; line++) begin
              logic [255:0] data;
              for (int word = 0; word < 8; word++) begin
                data[word*32+:32] = flash_entry(job.ppa, line * 8 + word);
              end
              dram_lines[(job.dest<<7)+longint'(line)] = data;
            end
          end else begin
            map_unc_events++;
            unc_floor.push_back(xlt_version);
          end
          load_due.push_back('{epoch: load_epoch[job.ctx], due: cycle + EPOCH_DELAY + 1});
          sched_mshr_read_done_valid  <= 1'b1;
          sched_mshr_read_done.ctx    <= ctx_t'(job.ctx);
          sched_mshr_read_done.status <= bad ? FS_UNCORRECTABLE : FS_OK;
          sched_mshr_read_done.token  <= '0;
          break;
        end
      end

      // write-backs: the image is taken when the slot is handed over
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready) begin
        wb_job_t job;
        job.due   = cycle + random_range(wb_delay / 2, wb_delay);
        job.mpn   = mshr_alloc_wb.mpn;
        job.cslot = mshr_alloc_wb.cslot;
        job.ppa   = next_ppa;
        next_ppa += 4;
        if (wb_in_flight.exists(job.cslot)) begin
          $error("alloc: second write-back of cache slot %0d while one is in flight", job.cslot);
        end
        wb_in_flight[job.cslot] = 1;
        for (int line = 0; line < LINES_PER_SLOT; line++) begin
          logic [255:0] data;
          data = dram_peek((CACHE_BASE >> 5) + longint'(job.cslot) * LINES_PER_SLOT + line);
          for (int word = 0; word < 8; word++) begin
            flash_words[longint'(job.ppa)*4096+line*8+word] = data[word*32+:32];
          end
        end
        wb_jobs.push_back(job);
      end
      gtd_mshr_wb_done_valid <= 1'b0;
      for (int index = 0; index < wb_jobs.size(); index++) begin
        if (wb_jobs[index].due <= cycle) begin
          wb_job_t job;
          job = wb_jobs[index];
          wb_jobs.delete(index);
          directory[job.mpn] = job.ppa;
          wb_in_flight.delete(job.cslot);
          writebacks_done++;
          gtd_mshr_wb_done_valid <= 1'b1;
          gtd_mshr_wb_done.mpn   <= mpn_t'(job.mpn);
          gtd_mshr_wb_done.cslot <= cslot_t'(job.cslot);
          gtd_mshr_wb_done.ppa   <= ppa_t'(job.ppa);
          break;
        end
      end

      mshr_gtd_lookup_ready <= chance(ready_percent);
      mshr_sched_read_ready <= chance(ready_percent);
      mshr_alloc_wb_ready   <= chance(wb_ready_percent);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // REFERENCE MAP
  typedef struct {
    bit valid;
    xlt_op_e op;
    int unsigned lpn;
    entry_t value;
    entry_t expected;
    bit uncounted;
    longint unsigned floor_version;  // every version answered before this request was issued
    int unsigned allowed_count;
    entry_t allowed[ALLOWED_MAX];
    bit overlapping;  // directed overlap with updates of the same entry
  } pending_t;

  typedef struct {
    longint unsigned version;
    entry_t old_entry;
    entry_t new_entry;
  } applied_t;

  entry_t reference[int unsigned];
  bit update_locked[int unsigned];
  entry_t update_value[int unsigned];  // newest value an update in flight may leave
  pending_t pending[int unsigned];  // by ctx
  int unsigned next_ctx;
  int unsigned cmd_outstanding;
  int unsigned alloc_outstanding;
  int unsigned gc_outstanding;
  int unsigned gc_outstanding_max;
  xlt_req_t cmd_queue[$];
  xlt_req_t alloc_queue[$];
  xlt_req_t gc_queue[$];
  int unsigned lookup_counted[MM_EPOCHS];  // host lookups counted by mm_xlt
  int unsigned lookup_answered[MM_EPOCHS];  // host lookup results carrying each epoch
  int unsigned gc_lookups_done;
  int unsigned gc_cas_won;
  bit send_uncounted;  // swaps sent now name a slot that the recount left out
  int unsigned uncounted_won;
  int unsigned gc_cas_lost;
  longint unsigned max_version;
  bit versions_seen[longint unsigned];
  int unsigned responses;
  int unsigned lookups_done;
  int unsigned updates_done;
  int unsigned expected_dec[int unsigned];
  int unsigned expected_inc[int unsigned];
  int unsigned got_dec[int unsigned];
  int unsigned got_inc[int unsigned];
  int unsigned wb_records[int unsigned];
  bit released[int unsigned];
  bit release_requested[int unsigned];
  int unsigned releases_done;
  wb_release_t release_queue[$];
  int unsigned wbdone_due[$];
  wb_slot_t wbdone_slots[$];
  int unsigned next_slot;
  int unsigned wb_lpns[$];  // LPNs last written with a write-buffer value
  bit measuring;
  bit overlap_mode;
  applied_t applied[int unsigned][$];  // overlapping updates by LPN, in answer order
  entry_t overlap_history[int unsigned][$];  // values sent to an LPN while overlapping
  int unsigned measured_responses;

  function automatic entry_t reference_entry(int unsigned lpn);
    int unsigned mpn;
    mpn = lpn >> 12;
    if (reference.exists(lpn)) return reference[lpn];
    if (!directory.exists(mpn)) return MM_ENTRY_UNMAPPED;
    if (unc_ppa.exists(directory[mpn])) return MM_ENTRY_UNC;
    return flash_entry(directory[mpn], lpn & 12'hFFF);
  endfunction

  function automatic int unsigned set_of_page(int unsigned mpn);
    int unsigned hash = 0;
    for (int base = 0; base < MM_MPN_W; base += SET_W) begin
      hash = hash ^ ((mpn >> base) & (SETS - 1));
    end
    return hash;
  endfunction

  // Queue one request; updates lock their entry until they are answered
  task automatic send(input requester_e src, input xlt_op_e op, input int unsigned lpn,
                      input entry_t value, input entry_t expected);
    xlt_req_t request;
    request.op       = op;
    request.src      = src;
    request.ctx      = ctx_t'(next_ctx);
    request.lpn      = lpn_t'(lpn);
    request.value    = value;
    request.expected = expected;
    request.uncounted = op == XOP_CAS && send_uncounted;
    next_ctx         = (next_ctx + 1) & 16'hFFFF;
    if (op != XOP_LOOKUP) begin
      if (flush_watch) flush_touched[lpn] = 1'b1;
      update_locked[lpn] = 1'b1;
      update_value[lpn]  = (op == XOP_TRIM) ? MM_ENTRY_UNMAPPED : value;
      if (overlap_mode) overlap_history[lpn].push_back(update_value[lpn]);
      // lookups already in flight may see this update
      foreach (pending[ctx]) begin
        if (pending[ctx].op == XOP_LOOKUP && pending[ctx].lpn == lpn &&
            pending[ctx].allowed_count < ALLOWED_MAX) begin
          pending[ctx].allowed[pending[ctx].allowed_count] = update_value[lpn];
          pending[ctx].allowed_count++;
        end
      end
    end
    if (src == REQ_CMD) cmd_queue.push_back(request);
    else if (src == REQ_GC) gc_queue.push_back(request);
    else alloc_queue.push_back(request);
  endtask

  task automatic record_issue(input xlt_req_t request);
    pending_t entry;
    entry.valid         = 1'b1;
    entry.op            = request.op;
    entry.lpn           = request.lpn;
    entry.value         = request.value;
    entry.expected      = request.expected;
    entry.uncounted     = request.uncounted;
    entry.floor_version = max_version;
    entry.allowed_count = 1;
    entry.allowed[0]    = reference_entry(request.lpn);
    entry.overlapping   = overlap_mode;
    if (request.op == XOP_LOOKUP && update_locked.exists(request.lpn)) begin
      entry.allowed[1]    = update_value[request.lpn];
      entry.allowed_count = 2;
    end
    if (request.op == XOP_LOOKUP && overlap_history.exists(request.lpn)) begin
      foreach (overlap_history[request.lpn][index]) begin
        if (entry.allowed_count < ALLOWED_MAX) begin
          entry.allowed[entry.allowed_count] = overlap_history[request.lpn][index];
          entry.allowed_count++;
        end
      end
    end
    if (pending.exists(request.ctx)) $error("bench: ctx %0d reused while in flight", request.ctx);
    pending[request.ctx] = entry;
  endtask

  task automatic check_response(input requester_e port, input xlt_rsp_t rsp);
    pending_t entry;
    entry_t   expected_old;
    if (!pending.exists(rsp.ctx)) begin
      $error("rsp: unknown ctx %0d on port %0d", rsp.ctx, port);
      errors++;
      return;
    end
    entry = pending[rsp.ctx];
    pending.delete(rsp.ctx);
    responses++;
    if (measuring) measured_responses++;
    if (rsp.src != port || rsp.op != entry.op || rsp.lpn != lpn_t'(entry.lpn)) begin
      $error("rsp: ctx %0d header mismatch (src %0d op %0d lpn %0h)", rsp.ctx, rsp.src, rsp.op,
             rsp.lpn);
      errors++;
    end
    if (port == REQ_CMD) cmd_outstanding--;
    else if (port == REQ_GC) gc_outstanding--;
    else alloc_outstanding--;

    if (entry.op == XOP_LOOKUP) begin
      bit found = 1'b0;
      for (int index = 0; index < entry.allowed_count; index++) begin
        if (entry.allowed[index] == rsp.entry) found = 1'b1;
      end
      if (!found) begin
        $error("lookup: lpn %0h returned %08h, expected %08h (cycle %0d)", entry.lpn, rsp.entry,
               entry.allowed[0], cycle);
        errors++;
      end
      // A host lookup result carries the epoch mm_xlt counted it in, no earlier than the count
      if (port == REQ_CMD) begin
        answer_epoch[entry.lpn] = rsp.epoch;
        lookup_answered[rsp.epoch]++;
        if (lookup_answered[rsp.epoch] > lookup_counted[rsp.epoch]) begin
          $error("epoch: lookup of lpn %0h answered in epoch %0d before it was counted", entry.lpn,
                 rsp.epoch);
          errors++;
        end
      end
      if (port == REQ_GC) gc_lookups_done++;
      if (rsp.entry.wb && port == REQ_CMD) begin
        if (released.exists(rsp.entry.value)) begin
          $error("lookup: lpn %0h returned write-buffer slot %0h after its release", entry.lpn,
                 rsp.entry.value);
          errors++;
        end
        wb_records[rsp.entry.value] = wb_records.exists(rsp.entry.value) ?
            wb_records[rsp.entry.value] + 1 : 1;
        wbdone_due.push_back(cycle + random_range(0, 40));
        wbdone_slots.push_back(rsp.entry.value);
      end
      lookups_done++;
      return;
    end

    // overlapping writes and trims are checked as a chain once they have all answered
    if (entry.overlapping && entry.op != XOP_CAS) begin
      applied_t record;
      record.version   = rsp.version;
      record.old_entry = rsp.entry;
      record.new_entry = (entry.op == XOP_TRIM) ? MM_ENTRY_UNMAPPED : entry.value;
      applied[entry.lpn].push_back(record);
      if (rsp.version == 0 || versions_seen.exists(rsp.version)) begin
        $error("update: lpn %0h version %0d not fresh", entry.lpn, rsp.version);
        errors++;
      end
      versions_seen[rsp.version] = 1'b1;
      if (rsp.version > max_version) max_version = rsp.version;
      if (mm_entry_is_ppa(rsp.entry)) expected_dec[rsp.entry.value]++;
      updates_done++;
      return;
    end

    // updates answer with the entry they replaced
    expected_old = reference_entry(entry.lpn);
    if (rsp.entry != expected_old) begin
      $error("update: lpn %0h op %0d old %08h, expected %08h", entry.lpn, entry.op, rsp.entry,
             expected_old);
      errors++;
    end
    update_locked.delete(entry.lpn);
    update_value.delete(entry.lpn);
    updates_done++;
    if (entry.op == XOP_CAS) begin
      bit should_win;
      should_win = expected_old == entry.expected;
      if (rsp.cas_ok != should_win) begin
        $error("cas: lpn %0h cas_ok %0b, expected %0b", entry.lpn, rsp.cas_ok, should_win);
        errors++;
      end
      if (port == REQ_GC) begin
        if (should_win) gc_cas_won++;
        else gc_cas_lost++;
      end
      if (should_win) begin
        reference[entry.lpn] = entry.value;
        if (mm_entry_is_ppa(expected_old) && !entry.uncounted) expected_dec[expected_old.value]++;
        if (mm_entry_is_ppa(expected_old) && entry.uncounted) uncounted_won++;
        if (mm_entry_is_ppa(entry.value)) expected_inc[entry.value.value]++;
      end
      // A swap to the uncorrectable value that wins is stamped like a trim, other swaps are not
      if (should_win && entry.value == MM_ENTRY_UNC) begin
        if (rsp.version == 0 || rsp.version <= entry.floor_version ||
            versions_seen.exists(rsp.version)) begin
          $error("cas: lpn %0h mark version %0d (floor %0d) not fresh", entry.lpn, rsp.version,
                 entry.floor_version);
          errors++;
        end
        versions_seen[rsp.version] = 1'b1;
        if (rsp.version > max_version) max_version = rsp.version;
      end else if (rsp.version != 0) begin
        $error("cas: lpn %0h version %0d on a swap that takes none", entry.lpn, rsp.version);
        errors++;
      end
      if (entry.expected.wb) begin
        release_queue.push_back('{slot: entry.expected.value, fence: rsp.fence});
        release_requested[entry.expected.value] = 1'b1;
      end
      return;
    end
    if (rsp.version == 0 || rsp.version <= entry.floor_version || versions_seen.exists(
            rsp.version
        )) begin
      $error("update: lpn %0h version %0d (floor %0d) not fresh", entry.lpn, rsp.version,
             entry.floor_version);
      errors++;
    end
    versions_seen[rsp.version] = 1'b1;
    if (rsp.version > max_version) max_version = rsp.version;
    if (mm_entry_is_ppa(expected_old)) expected_dec[expected_old.value]++;
    reference[entry.lpn] = (entry.op == XOP_TRIM) ? MM_ENTRY_UNMAPPED : entry.value;
    if (entry.op == XOP_WRITE) wb_lpns.push_back(entry.lpn);
  endtask

  // REQUEST DRIVERS AND RESPONSE MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_xlt_req_valid       <= 1'b0;
      alloc_xlt_req_valid     <= 1'b0;
      gc_xlt_req_valid        <= 1'b0;
      cmd_xlt_wbdone_valid    <= 1'b0;
      alloc_xlt_release_valid <= 1'b0;
      xlt_cmd_release_ready   <= 1'b0;
    end else begin
      // epoch counts of host lookups, taken before the results of the same cycle
      if (xlt_blk_epoch_inc.valid) begin
        if (xlt_blk_epoch_inc.epoch != blk_epoch_last) begin
          $error("epoch: lookup counted in epoch %0d while epoch %0d was current",
                 xlt_blk_epoch_inc.epoch, blk_epoch_last);
          errors++;
        end
        lookup_counted[xlt_blk_epoch_inc.epoch]++;
      end

      // responses
      if (xlt_cmd_rsp_valid) check_response(REQ_CMD, xlt_cmd_rsp);
      if (xlt_alloc_rsp_valid) check_response(REQ_ALLOC, xlt_alloc_rsp);
      if (xlt_gc_rsp_valid) check_response(REQ_GC, xlt_gc_rsp);

      // requests
      if (cmd_xlt_req_valid && cmd_xlt_req_ready) begin
        record_issue(cmd_xlt_req);
        void'(cmd_queue.pop_front());
      end
      if (alloc_xlt_req_valid && alloc_xlt_req_ready) begin
        record_issue(alloc_xlt_req);
        void'(alloc_queue.pop_front());
      end
      if (gc_xlt_req_valid && gc_xlt_req_ready) begin
        record_issue(gc_xlt_req);
        void'(gc_queue.pop_front());
      end
      if (!gc_xlt_req_valid || gc_xlt_req_ready) begin
        gc_xlt_req_valid <= 1'b0;
        if (gc_queue.size() != 0 && gc_outstanding < GC_CREDITS && chance(90)) begin
          gc_xlt_req_valid <= 1'b1;
          gc_xlt_req       <= gc_queue[0];
          gc_outstanding++;
          if (gc_outstanding > gc_outstanding_max) gc_outstanding_max = gc_outstanding;
        end
      end
      if (!cmd_xlt_req_valid || cmd_xlt_req_ready) begin
        cmd_xlt_req_valid <= 1'b0;
        if (cmd_queue.size() != 0 && cmd_outstanding < CMD_CREDITS && (measuring || chance(
                85
            ))) begin
          cmd_xlt_req_valid <= 1'b1;
          cmd_xlt_req       <= cmd_queue[0];
          cmd_outstanding++;
        end
      end
      if (!alloc_xlt_req_valid || alloc_xlt_req_ready) begin
        alloc_xlt_req_valid <= 1'b0;
        if (alloc_queue.size() != 0 && alloc_outstanding < ALLOC_CREDITS && chance(85)) begin
          alloc_xlt_req_valid <= 1'b1;
          alloc_xlt_req       <= alloc_queue[0];
          alloc_outstanding++;
        end
      end

      // lookup records returned by the front end
      cmd_xlt_wbdone_valid <= 1'b0;
      if (wbdone_due.size() != 0 && wbdone_due[0] <= cycle) begin
        wb_slot_t slot;
        void'(wbdone_due.pop_front());
        slot = wbdone_slots.pop_front();
        cmd_xlt_wbdone_valid <= 1'b1;
        cmd_xlt_wbdone_slot  <= slot;
        wb_records[slot]--;
      end

      // releases toward the map
      if (alloc_xlt_release_valid && alloc_xlt_release_ready) begin
        alloc_xlt_release_valid <= 1'b0;
      end
      if ((!alloc_xlt_release_valid || alloc_xlt_release_ready) && release_queue.size() != 0 &&
          chance(
              80
          )) begin
        alloc_xlt_release_valid <= 1'b1;
        alloc_xlt_release       <= release_queue.pop_front();
      end

      // releases toward the front end
      if (xlt_cmd_release_valid && xlt_cmd_release_ready) begin
        wb_slot_t slot;
        slot = xlt_cmd_release_slot;
        if (!release_requested.exists(slot) || released.exists(slot)) begin
          $error("release: slot %0h released without a request or twice", slot);
          errors++;
        end
        if (wb_records.exists(slot) && wb_records[slot] != 0) begin
          $error("release: slot %0h released with %0d lookup records open", slot, wb_records[slot]);
          errors++;
        end
        released[slot] = 1'b1;
        releases_done++;
      end
      xlt_cmd_release_ready <= chance(ready_percent);
    end
  end

  // VALID-COUNT DELTAS
  always @(posedge clk) begin
    if (rst_n && xlt_blk_delta_valid) begin
      if (xlt_blk_delta.count != 3'd1) $error("delta: count %0d", xlt_blk_delta.count);
      if (xlt_blk_delta.dec_valid) got_dec[xlt_blk_delta.dec_ppa]++;
      if (xlt_blk_delta.inc_valid) got_inc[xlt_blk_delta.inc_ppa]++;
    end
    blk_xlt_delta_afull <= rst_n && chance(5);
  end

  // LOCATION EPOCHS
  // The current epoch moves on every epoch_period cycles, as erase fences would move it
  epoch_t blk_epoch_last;
  epoch_t epoch_manual;
  epoch_t answer_epoch[int unsigned];  // by LPN, epoch of its last host lookup result
  int unsigned takes_seen;
  int unsigned take_pages[int unsigned];

  always @(posedge clk) begin
    blk_epoch_last <= blk_epoch;
    if (!rst_n) begin
      blk_epoch <= '0;
    end else if (epoch_period == 0) begin
      blk_epoch <= epoch_manual;
    end else if (cycle % epoch_period == 0) begin
      blk_epoch <= blk_epoch + epoch_t'(1);
    end
  end

  function automatic bit cslot_allowed(longint unsigned frame);
    longint unsigned cslot = (frame - (CACHE_BASE >> 12)) >> 2;
    return (cslot % MM_CACHE_WAYS) < way_limit && (cslot / MM_CACHE_WAYS) < (1 << set_bits);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (mshr_blk_epoch_dec[lane].valid) begin
          automatic int found = -1;
          automatic epoch_t epoch = mshr_blk_epoch_dec[lane].epoch;
          foreach (load_due[index]) begin
            if (load_due[index].epoch == epoch) begin
              found = index;
              break;
            end
          end
          if (found < 0) begin
            $error("epoch: load left epoch %0d before its read finished", epoch);
            errors++;
          end else begin
            load_due.delete(found);
          end
          load_taken[epoch]++;
        end
      end
      foreach (load_due[index]) begin
        if (load_due[index].due < cycle) begin
          $error("epoch: load not taken out of epoch %0d in time", load_due[index].epoch);
          errors++;
          load_due.delete(index);
          break;
        end
      end
      // every way taken must lie inside the cache limit
      if (xlt_mshr_miss_valid && xlt_mshr_miss.kind == MISS_TAKE) begin
        takes_seen++;
        take_pages[int'(xlt_mshr_miss.mpn)] = 1;
        if (way_limit != 0 && !cslot_allowed((CACHE_BASE >> 12) + 4 * xlt_mshr_miss.cslot)) begin
          $error("limit: way %0d of set %0d taken", xlt_mshr_miss.cslot % MM_CACHE_WAYS,
                 xlt_mshr_miss.cslot / MM_CACHE_WAYS);
          errors++;
        end
      end
    end
  end

  // INTERRUPTS AND STATISTICS
  // JOURNAL MODEL
  // Every uncorrectable map read is offered as a mark of a map page with version 0, and the marks
  // are acknowledged in order after a random delay.
  int unsigned unc_marks;
  int unsigned unc_mark_due[$];

  always @(posedge clk) begin
    ckpt_mshr_event_ack <= 1'b0;
    mshr_ckpt_event_ready <= ($urandom % 4) != 0;
    if (!rst_n) begin
      unc_mark_due.delete();
      unc_floor.delete();
    end else begin
      if (mshr_ckpt_event_valid && mshr_ckpt_event_ready) begin
        journal_unc_t mark;
        int unsigned due;
        version_t floor;
        mark = journal_unc_t'(mshr_ckpt_event.payload[$bits(journal_unc_t)-1:0]);
        unc_marks++;
        floor = unc_floor.size() != 0 ? unc_floor.pop_front() : '1;
        // The mark carries the last version stamped when the failed read came back
        if (mshr_ckpt_event.kind != JR_UNC || !mark.map || mark.version < floor ||
            mark.version > xlt_version) begin
          $error("journal: event of kind %0d map %0d version %0d is not a map-page mark of versions %0d to %0d",
                 mshr_ckpt_event.kind, mark.map, mark.version, floor, xlt_version);
          errors++;
        end
        due = cycle + 1 + ($urandom % 60);
        if (unc_mark_due.size() != 0 && unc_mark_due[$] >= due) due = unc_mark_due[$] + 1;
        unc_mark_due.push_back(due);
      end
      if (unc_mark_due.size() != 0 && unc_mark_due[0] <= cycle) begin
        void'(unc_mark_due.pop_front());
        ckpt_mshr_event_ack <= 1'b1;
      end
    end
  end

  int unsigned map_unc_irqs;
  int unsigned hits_counted;
  int unsigned misses_counted;
  int unsigned requests_sent;
  int unsigned flush_done_count;
  int unsigned flushes_checked;
  int unsigned flush_period;
  bit flush_watch;  // updates sent while set are left out of the flush check
  bit flush_touched[int unsigned];
  int unsigned writebacks_counted;
  int unsigned writebacks_handed;
  always @(posedge clk) begin
    if (rst_n) begin
      if (mshr_csr_irq.map_unc) map_unc_irqs++;
      if (xlt_csr_stat.map_hit) hits_counted++;
      if (xlt_csr_stat.map_miss) misses_counted++;
      if (cmd_xlt_req_valid && cmd_xlt_req_ready) requests_sent++;
      if (alloc_xlt_req_valid && alloc_xlt_req_ready) requests_sent++;
      if (gc_xlt_req_valid && gc_xlt_req_ready) requests_sent++;
      if (mshr_csr_stat.writeback) writebacks_counted++;
      if (mshr_alloc_wb_valid && mshr_alloc_wb_ready) writebacks_handed++;
      if (mshr_ckpt_flush_done_valid) flush_done_count++;
      if (ckpt_mshr_flush_valid && ckpt_mshr_flush_ready) flush_request_count++;
    end
  end

  // JOURNAL RESERVE
  // Once the reserve flag has been up for a few cycles, a write-back starts only from the visits of
  // a running flush.
  int unsigned reserve_period;
  int unsigned flush_request_count;
  int unsigned reserve_flush_starts;
  int unsigned reserve_windows;
  logic [7:0] reserve_history;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_history <= '0;
    end else begin
      reserve_history <= {reserve_history[6:0], ckpt_mshr_reserve};
      if (xlt_mshr_wb_valid && &reserve_history) begin
        if (flush_request_count != flush_done_count) begin
          reserve_flush_starts++;
        end else begin
          $error("reserve: a write-back started outside a flush while only the reserve was left");
          errors++;
        end
      end
    end
  end

  task automatic reserve_windows_run();
    while (cycle < cycles_limit) begin
      wait_cycles(reserve_period);
      ckpt_mshr_reserve = 1'b1;
      reserve_windows++;
      wait_cycles(reserve_period / 2);
      ckpt_mshr_reserve = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // SEQUENCES
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    return cmd_queue.size() == 0 && alloc_queue.size() == 0 && gc_queue.size() == 0 &&
        pending.size() == 0 && !cmd_xlt_req_valid && !alloc_xlt_req_valid && !gc_xlt_req_valid &&
        release_queue.size() == 0 && load_due.size() == 0 &&
        !alloc_xlt_release_valid && wbdone_due.size() == 0 &&
        release_requested.size() == released.size();
  endfunction

  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      $error("drain: not idle after %0d cycles (%0d in flight)", limit, pending.size());
      errors++;
    end
  endtask

  task automatic reset_block(input int unsigned low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(low_cycles);
    // everything the block held is gone, and the map falls back to the directory
    reference.delete();
    update_locked.delete();
    update_value.delete();
    pending.delete();
    cmd_queue.delete();
    alloc_queue.delete();
    cmd_outstanding   = 0;
    alloc_outstanding = 0;
    max_version       = 0;
    versions_seen.delete();
    expected_dec.delete();
    expected_inc.delete();
    got_dec.delete();
    got_inc.delete();
    wb_records.delete();
    release_queue.delete();
    wbdone_due.delete();
    wbdone_slots.delete();
    wb_lpns.delete();
    release_requested.delete();
    released.delete();
    gc_queue.delete();
    gc_outstanding = 0;
    load_epoch.delete();
    load_due.delete();
    answer_epoch.delete();
    foreach (lookup_counted[epoch]) begin
      lookup_counted[epoch]  = 0;
      lookup_answered[epoch] = 0;
      load_counted[epoch]    = 0;
      load_taken[epoch]      = 0;
    end
    // a statistics pulse due in the cycle after a transfer is lost with the reset
    hits_counted       = 0;
    misses_counted     = 0;
    requests_sent      = 0;
    writebacks_counted = 0;
    writebacks_handed  = 0;
    map_unc_irqs       = 0;
    unc_marks          = 0;
    map_unc_events     = 0;
    // requests wait at the ports from the first cycle after reset, through the tag sweep
    for (int index = 0; index < 4; index++) send(REQ_CMD, XOP_LOOKUP, lpn_in(index), '0, '0);
    @(negedge clk);
    rst_n = 1'b1;
    while (!(xlt_csr_init_done && mshr_csr_init_done)) @(posedge clk);
  endtask

  function automatic entry_t fresh_slot();
    entry_t entry;
    entry.wb    = 1'b1;
    entry.value = MM_PPA_W'(next_slot);
    next_slot++;
    return entry;
  endfunction

  function automatic entry_t fresh_ppa();
    entry_t entry;
    entry.wb    = 1'b0;
    entry.value = MM_PPA_W'(next_ppa);
    next_ppa++;
    return entry;
  endfunction

  // Store a flash image for a map page so that its first load comes from flash
  task automatic preload_page(input int unsigned mpn);
    directory[mpn] = 32'h0001_0000 + mpn * 4;
  endtask

  function automatic int unsigned lpn_in(int unsigned mpn);
    return (mpn << 12) | ($urandom & 12'hFFF);
  endfunction

  // One random request on the pages [first, first + count)
  task automatic random_request(input int unsigned first, input int unsigned count,
                                input int unsigned update_percent);
    int unsigned lpn;
    int unsigned kind;
    lpn  = lpn_in(first + ($urandom % count));
    kind = $urandom % 100;
    if (chance(gc_percent)) begin
      gc_request(lpn);
      return;
    end
    if (kind >= update_percent || update_locked.exists(lpn)) begin
      if (cmd_queue.size() < 8) send(REQ_CMD, XOP_LOOKUP, lpn, '0, '0);
      return;
    end
    if (kind < update_percent / 4 && wb_lpns.size() != 0 && alloc_queue.size() < 8) begin
      // move a buffered write to flash, or fail on a stale expectation
      int unsigned target;
      target = wb_lpns.pop_front();
      if (!update_locked.exists(target)) begin
        entry_t expected;
        expected = reference_entry(target);
        if (!expected.wb) expected = fresh_slot();
        send(REQ_ALLOC, XOP_CAS, target, fresh_ppa(), expected);
      end
    end else if (kind < update_percent / 3) begin
      if (cmd_queue.size() < 8) send(REQ_CMD, XOP_TRIM, lpn, '0, '0);
    end else begin
      if (cmd_queue.size() < 8) send(REQ_CMD, XOP_WRITE, lpn, fresh_slot(), '0);
    end
  endtask

  // A GC check of one slot, or the swap that relocates it: from the PPA the entry holds to a new
  // PPA or to the uncorrectable value, now and then from a PPA it no longer holds
  task automatic gc_request(input int unsigned lpn);
    entry_t current;
    entry_t value;
    entry_t expected;
    if (gc_queue.size() >= 8) return;
    if (update_locked.exists(lpn) || chance(50)) begin
      send(REQ_GC, XOP_LOOKUP, lpn, '0, '0);
      return;
    end
    current = reference_entry(lpn);
    if (!mm_entry_is_ppa(current)) begin
      send(REQ_GC, XOP_LOOKUP, lpn, '0, '0);
      return;
    end
    value = chance(15) ? MM_ENTRY_UNC : fresh_ppa();
    expected = chance(15) ? fresh_ppa() : current;
    send(REQ_GC, XOP_CAS, lpn, value, expected);
  endtask

  task automatic random_traffic(input int unsigned first, input int unsigned count,
                                input int unsigned cycles, input int unsigned update_percent);
    for (int unsigned step = 0; step < cycles; step++) begin
      if (reset_at != 0 && cycle >= reset_at) begin
        reset_at = 0;
        reset_block(random_range(1, 5));
      end
      if (chance(70)) random_request(first, count, update_percent);
      @(posedge clk);
    end
  endtask

  // Read back every entry the reference has seen change
  task automatic read_back();
    foreach (reference[lpn]) begin
      while (cmd_queue.size() > 16) @(posedge clk);
      if (!update_locked.exists(lpn)) send(REQ_CMD, XOP_LOOKUP, lpn, '0, '0);
    end
  endtask

  // Pages whose map page number falls into set `set`
  function automatic int unsigned page_in_set(int unsigned set, int unsigned index);
    int unsigned found = 0;
    for (int unsigned mpn = 0; mpn < MAP_PAGES; mpn++) begin
      if (set_of_page(mpn) == set) begin
        if (found == index) return mpn;
        found++;
      end
    end
    return 0;
  endfunction

  // DIRECTED: one lookup hit per cycle on resident pages
  task automatic test_hit_rate();
    int unsigned start;
    int unsigned window;
    for (int unsigned mpn = 0; mpn < 256; mpn++) send(REQ_CMD, XOP_LOOKUP, lpn_in(mpn), '0, '0);
    drain(200000);
    dram_read_latency = 80;
    ready_percent     = 100;
    measuring         = 1'b1;
    window            = 20000;
    fork
      begin
        for (int unsigned step = 0; step < window + 400; step++) begin
          while (cmd_queue.size() < 4) send(REQ_CMD, XOP_LOOKUP, lpn_in($urandom % 256), '0, '0);
          @(posedge clk);
        end
      end
      begin
        wait_cycles(300);
        start = measured_responses;
        wait_cycles(window);
        $display("hit rate: %0d responses in %0d cycles", measured_responses - start, window);
        if ((measured_responses - start) * 100 < window * 95) begin
          $error("hit rate below 0.95 per cycle");
          errors++;
        end
      end
    join
    measuring = 1'b0;
    drain(20000);
  endtask

  // DIRECTED: DR-01, a swap acknowledged before an earlier lookup of the old slot returns
  task automatic test_dr01();
    int unsigned lpn;
    entry_t slot;
    lpn  = lpn_in(7);
    slot = fresh_slot();
    send(REQ_CMD, XOP_WRITE, lpn, slot, '0);
    drain(20000);
    slow_next_read = 3000;
    send(REQ_CMD, XOP_LOOKUP, lpn, '0, '0);
    wait_cycles(30);
    // the swap overlaps the slow lookup on purpose
    update_locked.delete(lpn);
    send(REQ_ALLOC, XOP_CAS, lpn, fresh_ppa(), slot);
    wait_cycles(1500);
    if (released.exists(slot.value)) begin
      $error("dr01: slot released while an older lookup was still in flight");
      errors++;
    end
    drain(20000);
    if (!released.exists(slot.value)) begin
      $error("dr01: slot never released");
      errors++;
    end
  endtask

  // DIRECTED: DR-04, an update during a write-back, then pressure, eviction and read-back
  task automatic test_dr04();
    int unsigned set;
    int unsigned pages[$];
    set = 5;
    for (int index = 0; index < 40; index++) pages.push_back(page_in_set(set, index));
    cfg.dirty_ways = 5'd16;
    wb_delay       = 3000;
    send(REQ_CMD, XOP_WRITE, pages[0] << 12, fresh_slot(), '0);
    send(REQ_CMD, XOP_WRITE, pages[1] << 12, fresh_slot(), '0);
    drain(20000);
    // a lookup in a set over the threshold starts the write-back
    cfg.dirty_ways = 5'd1;
    send(REQ_CMD, XOP_LOOKUP, pages[1] << 12, '0, '0);
    drain(20000);
    wait_cycles(50);
    if (writebacks_handed == 0) begin
      $error("dr04: two dirty ways over a threshold of one started no write-back");
      errors++;
    end
    // one of the two pages is now being written back; dirty both again
    send(REQ_CMD, XOP_WRITE, (pages[0] << 12) | 1, fresh_slot(), '0);
    send(REQ_CMD, XOP_WRITE, (pages[1] << 12) | 1, fresh_slot(), '0);
    drain(20000);
    for (int round = 0; round < 4; round++) begin
      for (int index = 2; index < 40; index++) begin
        send(REQ_CMD, XOP_WRITE, (pages[index] << 12) | round, fresh_slot(), '0);
        wait_cycles(3);
      end
      drain(100000);
    end
    wb_delay = 200;
    drain(100000);
    read_back();
    drain(100000);
  endtask

  // DIRECTED: many requests to one loading page, including a trim
  task automatic test_coalesce();
    int unsigned mpn;
    mpn         = 77;
    flash_delay = 2000;
    preload_page(mpn);
    for (int index = 0; index < 200; index++) begin
      send(REQ_CMD, XOP_LOOKUP, (mpn << 12) | (index % 50), '0, '0);
    end
    send(REQ_CMD, XOP_TRIM, (mpn << 12) | 60, '0, '0);
    send(REQ_CMD, XOP_WRITE, (mpn << 12) | 61, fresh_slot(), '0);
    drain(50000);
    send(REQ_CMD, XOP_LOOKUP, (mpn << 12) | 60, '0, '0);
    send(REQ_CMD, XOP_LOOKUP, (mpn << 12) | 61, '0, '0);
    flash_delay = 100;
    drain(20000);
  endtask

  // DIRECTED: evictions racing new misses on the same pages
  task automatic test_evict_race();
    int unsigned set;
    int unsigned pages[$];
    set = 9;
    for (int index = 0; index < 20; index++) begin
      pages.push_back(page_in_set(set, index));
      preload_page(pages[index]);
    end
    for (int round = 0; round < 50; round++) begin
      for (int index = 0; index < 20; index++) begin
        send(REQ_CMD, XOP_LOOKUP, lpn_in(pages[(index*7+round)%20]), '0, '0);
        wait_cycles($urandom % 3);
      end
    end
    drain(100000);
  endtask

  // DIRECTED: an uncorrectable map-page read
  task automatic test_map_unc();
    int unsigned mpn;
    int unsigned bad_ppa;
    mpn = 123;
    preload_page(mpn);
    bad_ppa = directory[mpn];
    unc_ppa[bad_ppa] = 1'b1;
    for (int index = 0; index < 20; index++) send(REQ_CMD, XOP_LOOKUP, lpn_in(mpn), '0, '0);
    drain(50000);
    if (map_unc_irqs == 0) begin
      $error("map_unc: no interrupt event");
      errors++;
    end
    // the page was installed dirty, so a zero threshold writes it back
    cfg.dirty_ways = 5'd0;
    send(REQ_CMD, XOP_LOOKUP, lpn_in(mpn), '0, '0);
    drain(50000);
    wait_cycles(2 * wb_delay);
    if (directory[mpn] == bad_ppa) begin
      $error("map_unc: page not written back after an uncorrectable load");
      errors++;
    end
    cfg.dirty_ways = 5'd8;
    send(REQ_CMD, XOP_WRITE, (mpn << 12) | 5, fresh_slot(), '0);
    drain(50000);
    send(REQ_CMD, XOP_LOOKUP, (mpn << 12) | 5, '0, '0);
    send(REQ_CMD, XOP_LOOKUP, (mpn << 12) | 6, '0, '0);
    for (int index = 1; index < 20; index++) begin
      send(REQ_CMD, XOP_LOOKUP, lpn_in(page_in_set(set_of_page(mpn), index)), '0, '0);
    end
    drain(50000);
    read_back();
    drain(50000);
  endtask

  // DIRECTED: a set full of dirty ways parks the next misses
  task automatic test_parked();
    int unsigned set;
    int unsigned pages[$];
    set = 3;
    for (int index = 0; index < 24; index++) pages.push_back(page_in_set(set, index));
    cfg.dirty_ways = 5'd16;
    wb_delay       = 4000;
    for (int index = 0; index < 16; index++) begin
      send(REQ_CMD, XOP_WRITE, pages[index] << 12, fresh_slot(), '0);
    end
    drain(50000);
    for (int index = 16; index < 24; index++) begin
      send(REQ_CMD, XOP_LOOKUP, pages[index] << 12, '0, '0);
      send(REQ_CMD, XOP_WRITE, (pages[index] << 12) | 1, fresh_slot(), '0);
    end
    drain(200000);
    read_back();
    drain(100000);
  endtask

  // DIRECTED: a fill waits for every lookup read issued before its way was taken
  task automatic test_fill_fence();
    int unsigned set;
    int unsigned pages[$];
    set = 11;
    for (int index = 0; index < 20; index++) begin
      pages.push_back(page_in_set(set, index));
      preload_page(pages[index]);
    end
    for (int index = 0; index < 16; index++)
      send(REQ_CMD, XOP_LOOKUP, lpn_in(pages[index]), '0, '0);
    drain(50000);
    late_reads = 16;
    for (int index = 0; index < 16; index++)
      send(REQ_CMD, XOP_LOOKUP, lpn_in(pages[index]), '0, '0);
    wait_cycles(40);
    flash_delay = 20;
    gtd_delay   = 5;
    for (int index = 16; index < 20; index++)
      send(REQ_CMD, XOP_LOOKUP, lpn_in(pages[index]), '0, '0);
    drain(50000);
  endtask

  // DIRECTED: a take right behind a lookup of its victim, then a request for the old page
  task automatic test_take_behind_lookup();
    int unsigned set;
    int unsigned pages[$];
    set            = 13;
    cfg.dirty_ways = 5'd16;
    for (int index = 0; index < 20; index++) begin
      pages.push_back(page_in_set(set, index));
      preload_page(pages[index]);
    end
    flash_delay = 20;
    gtd_delay   = 5;
    for (int round = 0; round < 4; round++) begin
      int unsigned clean;
      int unsigned incoming;
      clean    = pages[15 + round];
      incoming = pages[16 + round];
      // fifteen dirty ways leave the clean page as the only victim
      for (int index = 0; index < 15; index++) begin
        send(REQ_CMD, XOP_WRITE, (pages[index] << 12) | round, fresh_slot(), '0);
      end
      send(REQ_CMD, XOP_LOOKUP, lpn_in(clean), '0, '0);
      drain(50000);
      late_reads = 1;
      send(REQ_CMD, XOP_LOOKUP, lpn_in(clean), '0, '0);
      send(REQ_CMD, XOP_LOOKUP, lpn_in(incoming), '0, '0);
      send(REQ_CMD, XOP_LOOKUP, lpn_in(clean), '0, '0);
      drain(50000);
    end
  endtask

  // DIRECTED: one held lookup read fills the ring, and admission stops until it returns
  task automatic test_ring_full();
    int unsigned stalled;
    for (int mpn = 0; mpn < 8; mpn++) send(REQ_CMD, XOP_LOOKUP, lpn_in(mpn), '0, '0);
    drain(50000);
    slow_next_read = 2000;
    send(REQ_CMD, XOP_LOOKUP, lpn_in(0), '0, '0);
    wait_cycles(20);
    stalled = 0;
    for (int step = 0; step < 1500; step++) begin
      if (cmd_queue.size() < 4) send(REQ_CMD, XOP_LOOKUP, lpn_in($urandom % 8), '0, '0);
      if (cmd_xlt_req_valid && !cmd_xlt_req_ready) stalled++;
      @(posedge clk);
    end
    if (stalled < 1000) begin
      $error("ring_full: requests were admitted while the ring should be full (%0d)", stalled);
      errors++;
    end
    drain(50000);
  endtask

  // DIRECTED: a swap behind a held write of the same entry waits for it and fails
  task automatic test_cas_behind_write();
    int unsigned lpn;
    entry_t first;
    entry_t second;
    lpn    = lpn_in(21);
    first  = fresh_slot();
    second = fresh_slot();
    send(REQ_CMD, XOP_WRITE, lpn, first, '0);
    drain(20000);
    hold_next_write = 1500;
    send(REQ_CMD, XOP_WRITE, lpn, second, '0);
    wait_cycles(100);
    update_locked.delete(lpn);
    send(REQ_ALLOC, XOP_CAS, lpn, fresh_ppa(), first);
    drain(20000);
    // a stale swap after both writes finished fails as well
    send(REQ_CMD, XOP_WRITE, lpn, fresh_slot(), '0);
    drain(20000);
    send(REQ_ALLOC, XOP_CAS, lpn, fresh_ppa(), second);
    drain(20000);
    send(REQ_CMD, XOP_LOOKUP, lpn, '0, '0);
    drain(20000);
  endtask

  // DIRECTED: more pages than ways loading in one set, so the extra misses park on busy ways
  task automatic test_parked_loading();
    int unsigned set;
    int unsigned pages[$];
    set = 17;
    for (int index = 0; index < 24; index++) begin
      pages.push_back(page_in_set(set, index));
      preload_page(pages[index]);
    end
    flash_delay = 1000;
    // clean pages first, so that only pin releases can wake the parked misses
    for (int index = 0; index < 24; index++)
      send(REQ_CMD, XOP_LOOKUP, lpn_in(pages[index]), '0, '0);
    drain(100000);
    for (int index = 0; index < 24; index++) begin
      send(REQ_CMD, XOP_WRITE, lpn_in(pages[index]), fresh_slot(), '0);
    end
    drain(100000);
    flash_delay = 300;
    read_back();
    drain(100000);
  endtask

  // Check the overlapping updates answered so far as one chain per LPN, in version order
  task automatic settle_chains();
    foreach (applied[lpn]) begin
      applied_t chain [$];
      entry_t   value;
      chain = applied[lpn];
      chain.sort() with (item.version);
      value = reference_entry(lpn);
      foreach (chain[index]) begin
        if (chain[index].old_entry != value) begin
          $error("same entry: lpn %0h version %0d replaced %08h, expected %08h", lpn,
                 chain[index].version, chain[index].old_entry, value);
          errors++;
        end
        value = chain[index].new_entry;
      end
      reference[lpn] = value;
      update_locked.delete(lpn);
      update_value.delete(lpn);
    end
    applied.delete();
    overlap_history.delete();
  endtask

  // DIRECTED: writes and trims of one entry in flight together end as one chain
  task automatic test_same_entry();
    int unsigned lpns[$];
    for (int index = 0; index < 6; index++) lpns.push_back(lpn_in(index * 3));
    for (int batch = 0; batch < 20; batch++) begin
      overlap_mode = 1'b1;
      for (int round = 0; round < 5; round++) begin
        foreach (lpns[index]) begin
          if (chance(25)) send(REQ_CMD, XOP_TRIM, lpns[index], '0, '0);
          else send(REQ_CMD, XOP_WRITE, lpns[index], fresh_slot(), '0);
          if (chance(30)) send(REQ_CMD, XOP_LOOKUP, lpns[index], '0, '0);
        end
        wait_cycles($urandom % 30);
      end
      // lookups keep a bounded list of allowed values, so each batch is settled on its own
      drain(50000);
      overlap_mode = 1'b0;
      settle_chains();
    end
    read_back();
    drain(50000);
  endtask

  // DIRECTED: GC lookups and swaps, to new PPAs and to the uncorrectable value
  task automatic test_gc_cas();
    int unsigned lpns[$];
    entry_t olds[$];
    for (int unsigned mpn = 0; mpn < 24; mpn++) preload_page(mpn);
    for (int index = 0; index < 40; index++) begin
      int unsigned lpn;
      do lpn = lpn_in(index % 24); while (!mm_entry_is_ppa(reference_entry(lpn)));
      lpns.push_back(lpn);
      olds.push_back(reference_entry(lpn));
    end
    // lookups first, so that some swaps meet a loaded page and some a loading one
    foreach (lpns[index]) if (index % 2 == 0) send(REQ_GC, XOP_LOOKUP, lpns[index], '0, '0);
    foreach (lpns[index]) begin
      if (update_locked.exists(lpns[index])) continue;
      case (index % 4)
        0: send(REQ_GC, XOP_CAS, lpns[index], fresh_ppa(), olds[index]);
        1: send(REQ_GC, XOP_CAS, lpns[index], MM_ENTRY_UNC, olds[index]);
        2: send(REQ_GC, XOP_CAS, lpns[index], fresh_ppa(), fresh_ppa());
        default: begin
          // a host write lands first, so the relocation loses
          send(REQ_CMD, XOP_WRITE, lpns[index], fresh_slot(), '0);
          drain(50000);
          send(REQ_GC, XOP_CAS, lpns[index], fresh_ppa(), olds[index]);
        end
      endcase
    end
    drain(100000);
    // more lookups than GC credits, held at the port by the bench
    for (int index = 0; index < 3 * GC_CREDITS; index++) begin
      send(REQ_GC, XOP_LOOKUP, lpn_in(index % 24), '0, '0);
    end
    drain(100000);
    read_back();
    foreach (lpns[index]) send(REQ_GC, XOP_LOOKUP, lpns[index], '0, '0);
    drain(100000);
    if (gc_cas_won == 0 || gc_cas_lost == 0 || gc_outstanding_max < GC_CREDITS / 2) begin
      $error("gc: %0d swaps won, %0d lost, at most %0d outstanding", gc_cas_won, gc_cas_lost,
             gc_outstanding_max);
      errors++;
    end
  endtask

  // DIRECTED: swaps of the rebuild over slots that the recount left out take no count from them,
  // while other swaps in between still do
  task automatic test_gc_cas_uncounted();
    int unsigned lpns[$];
    entry_t olds[$];
    for (int unsigned mpn = 0; mpn < 8; mpn++) preload_page(mpn);
    for (int index = 0; index < 32; index++) begin
      int unsigned lpn;
      do lpn = lpn_in(index % 8); while (!mm_entry_is_ppa(reference_entry(lpn)));
      lpns.push_back(lpn);
      olds.push_back(reference_entry(lpn));
    end
    foreach (lpns[index]) begin
      if (update_locked.exists(lpns[index])) continue;
      send_uncounted = index % 2 == 0;
      case (index % 3)
        0: send(REQ_GC, XOP_CAS, lpns[index], fresh_ppa(), olds[index]);
        1: send(REQ_GC, XOP_CAS, lpns[index], MM_ENTRY_UNMAPPED, olds[index]);
        default: send(REQ_GC, XOP_CAS, lpns[index], fresh_ppa(), fresh_ppa());
      endcase
    end
    send_uncounted = 0;
    drain(100000);
    read_back();
    drain(100000);
    if (uncounted_won == 0 || gc_cas_lost == 0) begin
      $error("gc: %0d uncounted swaps won, %0d swaps lost", uncounted_won, gc_cas_lost);
      errors++;
    end
  endtask

  // DIRECTED: a host lookup is counted when it hits, so a miss is counted on its replay
  task automatic test_epoch_replay();
    int unsigned hit_lpn;
    int unsigned miss_lpns[$];
    epoch_period = 0;
    epoch_manual = 2'd0;
    preload_page(3);
    preload_page(9);
    hit_lpn = lpn_in(3);
    send(REQ_CMD, XOP_LOOKUP, hit_lpn, '0, '0);
    drain(50000);
    flash_hold   = 1'b1;
    epoch_manual = 2'd1;
    wait_cycles(4);
    send(REQ_CMD, XOP_LOOKUP, hit_lpn, '0, '0);
    for (int index = 0; index < 3; index++) begin
      miss_lpns.push_back(lpn_in(9));
      send(REQ_CMD, XOP_LOOKUP, miss_lpns[index], '0, '0);
    end
    wait_cycles(400);
    if (lookup_counted[1] != 1 || answer_epoch[hit_lpn] != 2'd1) begin
      $error("epoch: %0d lookups counted in epoch 1 while three wait on a load, expected 1",
             lookup_counted[1]);
      errors++;
    end
    epoch_manual = 2'd2;
    wait_cycles(4);
    flash_hold = 1'b0;
    drain(50000);
    foreach (miss_lpns[index]) begin
      if (answer_epoch[miss_lpns[index]] != 2'd2) begin
        $error("epoch: replayed lookup of lpn %0h answered in epoch %0d, expected 2",
               miss_lpns[index], answer_epoch[miss_lpns[index]]);
        errors++;
      end
    end
    if (lookup_counted[2] != 3 || lookup_counted[1] != 1) begin
      $error("epoch: %0d lookups counted in epoch 1 and %0d in epoch 2, expected 1 and 3",
             lookup_counted[1], lookup_counted[2]);
      errors++;
    end
    epoch_period = 41;
  endtask

  // Ask for a flush and return once it has been taken
  task automatic request_flush();
    @(negedge clk);
    ckpt_mshr_flush_valid = 1'b1;
    while (!ckpt_mshr_flush_ready) @(negedge clk);
    @(negedge clk);
    ckpt_mshr_flush_valid = 1'b0;
  endtask

  // Every entry written before the request must be in the newest flash copy of its page
  task automatic check_flushed(input entry_t snapshot[int unsigned], input string label);
    int unsigned wrong = 0;
    foreach (snapshot[lpn]) begin
      entry_t stored;
      if (flush_touched.exists(lpn)) continue;
      stored = directory.exists(lpn >> 12) ? flash_entry(directory[lpn>>12], lpn & 12'hFFF) :
          MM_ENTRY_UNMAPPED;
      if (stored != snapshot[lpn]) begin
        if (wrong < 5) begin
          $error("%s: lpn %0h holds %0h on flash after the flush, %0h was written before it",
                 label, lpn, stored, snapshot[lpn]);
        end
        wrong++;
      end
    end
    errors += wrong;
  endtask

  // Snapshot the settled entries, flush, and check them at the done pulse
  task automatic flush_and_check(input int unsigned limit, input string label);
    entry_t snapshot[int unsigned];
    int unsigned done_before;
    int unsigned started;
    foreach (reference[lpn]) begin
      if (!update_locked.exists(lpn)) snapshot[lpn] = reference[lpn];
    end
    flush_touched.delete();
    flush_watch = 1'b1;
    done_before = flush_done_count;
    started = cycle;
    request_flush();
    while (flush_done_count == done_before && cycle - started < limit) @(posedge clk);
    if (flush_done_count != done_before + 1) begin
      $error("%s: no done pulse within %0d cycles", label, limit);
      errors++;
    end
    check_flushed(snapshot, label);
    flush_watch = 1'b0;
    flushes_checked++;
    $display("%s: done after %0d cycles, %0d entries checked", label, cycle - started,
             snapshot.size());
  endtask

  // DIRECTED: write-back on request, with one page WRITING and dirty again at the request and
  // hits and misses on other pages while the flush runs
  task automatic test_flush();
    int unsigned set;
    int unsigned pages[$];
    int unsigned handed_before;
    int unsigned responses_before;
    set = 5;
    for (int index = 0; index < 2; index++) pages.push_back(page_in_set(set, index));
    cfg.dirty_ways = 5'd16;
    for (int mpn = 0; mpn < 300; mpn++) begin
      if (mpn % 3 != 0) preload_page(mpn);
      send(REQ_CMD, XOP_WRITE, lpn_in(mpn), fresh_slot(), '0);
      if (mpn % 2 == 0) send(REQ_CMD, XOP_TRIM, lpn_in(mpn), '0, '0);
      wait_cycles(2);
    end
    drain(200000);

    // one page of the set is being written back, and both are dirty again
    wb_delay = 3000;
    send(REQ_CMD, XOP_WRITE, pages[0] << 12, fresh_slot(), '0);
    send(REQ_CMD, XOP_WRITE, pages[1] << 12, fresh_slot(), '0);
    drain(20000);
    handed_before  = writebacks_handed;
    cfg.dirty_ways = 5'd1;
    send(REQ_CMD, XOP_LOOKUP, pages[1] << 12, '0, '0);
    drain(20000);
    wait_cycles(50);
    cfg.dirty_ways = 5'd16;
    wb_delay       = 400;
    if (writebacks_handed != handed_before + 1) begin
      $error("flush: %0d write-backs started in the set, expected one",
             writebacks_handed - handed_before);
      errors++;
    end
    send(REQ_CMD, XOP_WRITE, (pages[0] << 12) | 1, fresh_slot(), '0);
    send(REQ_CMD, XOP_WRITE, (pages[1] << 12) | 1, fresh_slot(), '0);
    drain(20000);

    // the flush, with traffic on other pages until it is done
    responses_before = responses;
    fork
      flush_and_check(400000, "flush");
      while (flushes_checked == 0) begin
        if (chance(50)) random_request(2000, 200, 40);
        @(posedge clk);
      end
    join
    if (responses == responses_before) begin
      $error("flush: no request answered while the flush ran");
      errors++;
    end
    $display("flush: %0d responses while it ran", responses - responses_before);
    drain(200000);

    // a second flush covers the traffic of the first
    flush_and_check(400000, "second flush");
    read_back();
    drain(100000);
  endtask

  // ---------------------------------------------------------------------------------------------
  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("pages=%d", working_pages)) working_pages = 1536;
    if (!$value$plusargs("read_latency=%d", dram_read_latency)) dram_read_latency = 40;
    if (!$value$plusargs("write_latency=%d", dram_write_latency)) dram_write_latency = 30;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 85;
    if (!$value$plusargs("overtake=%d", overtake)) overtake = 0;
    if (!$value$plusargs("updates=%d", update_percent)) update_percent = 40;
    if (!$value$plusargs("dirty_ways=%d", dirty_threshold)) dirty_threshold = 8;
    if (!$value$plusargs("gc=%d", gc_percent)) gc_percent = 0;
    if (!$value$plusargs("epoch_period=%d", epoch_period)) epoch_period = 97;
    if (!$value$plusargs("ways=%d", way_limit)) way_limit = 0;
    if (!$value$plusargs("set_bits=%d", set_bits)) set_bits = 31;
    void'($urandom(seed));
    slow_next_read   = 0;
    late_reads       = 0;
    hold_next_write  = 0;
    gtd_delay        = 60;
    flash_delay      = 300;
    wb_delay         = 400;
    wb_ready_percent = 70;
    next_ppa         = 32'h0100_0000;
    next_slot        = 1;
    next_ctx         = 0;
    errors           = 0;
    measuring        = 1'b0;
    overlap_mode     = 1'b0;
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.cache_base   = CACHE_BASE;
    cfg.dirty_ways   = 5'(dirty_threshold);
    if (overtake != 0) dram_write_latency = 4;

    // CACHE_LIMIT keeps its reset value unless a test shrinks the cache
    cfg.cache_ways = (way_limit != 0) ? 5'(way_limit) : 5'd16;
    cfg.cache_set_bits = 5'(set_bits);
    epoch_manual = '0;
    flash_hold = 1'b0;
    ckpt_mshr_flush_valid = 1'b0;
    ckpt_mshr_reserve = 1'b0;
    flush_watch = 1'b0;
    flushes_checked = 0;
    if (!$value$plusargs("flush_period=%d", flush_period)) flush_period = 0;
    if (!$value$plusargs("reserve_period=%d", reserve_period)) reserve_period = 0;

    rst_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    while (!(xlt_csr_init_done && mshr_csr_init_done)) @(posedge clk);

    case (test_name)
      "smoke": begin
        for (int index = 0; index < 20; index++) random_request(0, 4, 50);
        drain(50000);
      end
      "hit_rate": test_hit_rate();
      "dr01": test_dr01();
      "dr04": test_dr04();
      "coalesce": test_coalesce();
      "evict_race": test_evict_race();
      "map_unc": test_map_unc();
      "parked": test_parked();
      "fill_fence": test_fill_fence();
      "same_entry": test_same_entry();
      "take_behind_lookup": test_take_behind_lookup();
      "ring_full": test_ring_full();
      "parked_loading": test_parked_loading();
      "cas_behind_write": test_cas_behind_write();
      "gc_cas": test_gc_cas();
      "gc_cas_uncounted": test_gc_cas_uncounted();
      "epoch_replay": test_epoch_replay();
      "flush": test_flush();
      default: begin
        for (int mpn = 0; mpn < working_pages; mpn++) begin
          if (mpn % 32 != 5) preload_page(mpn);
        end
        if (flush_period != 0) begin
          fork
            random_traffic(0, working_pages, cycles_limit, update_percent);
            while (cycle < cycles_limit) begin
              wait_cycles(flush_period);
              flush_and_check(400000, "periodic flush");
            end
            if (reserve_period != 0) reserve_windows_run();
          join
          ckpt_mshr_reserve = 1'b0;
          if (flushes_checked == 0) begin
            $error("flush: no flush finished during the traffic");
            errors++;
          end
          if (reserve_period != 0) begin
            $display("reserve: %0d windows, %0d write-backs started by flushes inside them",
                     reserve_windows, reserve_flush_starts);
            if (reserve_flush_starts == 0) begin
              $error("reserve: no flush started a write-back while only the reserve was left");
              errors++;
            end
          end
        end else begin
          random_traffic(0, working_pages, cycles_limit, update_percent);
        end
        drain(200000);
        read_back();
        drain(200000);
      end
    endcase

    // FINAL ACCOUNTING
    wait_cycles(50);
    foreach (expected_dec[ppa]) begin
      if (!got_dec.exists(ppa) || got_dec[ppa] != expected_dec[ppa]) begin
        $error("delta: ppa %0h decremented %0d times, expected %0d", ppa, got_dec.exists(ppa
               ) ? got_dec[ppa] : 0, expected_dec[ppa]);
        errors++;
      end
    end
    foreach (expected_inc[ppa]) begin
      if (!got_inc.exists(ppa) || got_inc[ppa] != expected_inc[ppa]) begin
        $error("delta: ppa %0h incremented %0d times, expected %0d", ppa, got_inc.exists(ppa
               ) ? got_inc[ppa] : 0, expected_inc[ppa]);
        errors++;
      end
    end
    foreach (lookup_counted[epoch]) begin
      if (lookup_counted[epoch] != lookup_answered[epoch]) begin
        $error("epoch: %0d host lookups counted in epoch %0d, %0d answered in it",
               lookup_counted[epoch], epoch, lookup_answered[epoch]);
        errors++;
      end
      if (load_counted[epoch] != load_taken[epoch]) begin
        $error("epoch: %0d loads counted in epoch %0d, %0d taken out", load_counted[epoch], epoch,
               load_taken[epoch]);
        errors++;
      end
    end
    if (way_limit != 0 && (take_pages.size() < 2 || takes_seen <= (1 << set_bits) * way_limit)) begin
      $error("limit: %0d takes of %0d pages never needed an eviction", takes_seen,
             take_pages.size());
      errors++;
    end
    if (got_dec.size() != expected_dec.size() || got_inc.size() != expected_inc.size()) begin
      $error("delta: unexpected deltas");
      errors++;
    end
    for (longint unsigned version = 1; version <= max_version; version++) begin
      if (!versions_seen.exists(version)) begin
        $error("version %0d never returned", version);
        errors++;
        break;
      end
    end
    if (hits_counted + misses_counted != requests_sent) begin
      $error("stat: %0d hits and %0d misses counted for %0d requests", hits_counted,
             misses_counted, requests_sent);
      errors++;
    end
    if (writebacks_counted != writebacks_handed) begin
      $error("stat: %0d write-backs counted, %0d handed to the allocator", writebacks_counted,
             writebacks_handed);
      errors++;
    end
    if (map_unc_irqs != map_unc_events) begin
      $error("irq: %0d map_unc events for %0d uncorrectable map reads", map_unc_irqs,
             map_unc_events);
      errors++;
    end
    if (unc_marks != map_unc_events) begin
      $error("journal: %0d map-page marks for %0d uncorrectable map reads", unc_marks,
             map_unc_events);
      errors++;
    end
    foreach (release_requested[slot]) begin
      if (!released.exists(slot)) begin
        $error("release: slot %0h requested but not released", slot);
        errors++;
      end
    end
    $display("%0d responses (%0d lookups, %0d updates), %0d releases, %0d write-backs, %0d cycles",
             responses, lookups_done, updates_done, releases_done, writebacks_done, cycle);
    $display("%0d GC lookups, %0d GC swaps won, %0d lost, %0d takes of %0d pages", gc_lookups_done,
             gc_cas_won, gc_cas_lost, takes_seen, take_pages.size());
    if (responses == 0) begin
      $error("no responses");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 3_000_000;
    wait (cycle >= limit);
    $error("watchdog: %0d cycles", limit);
    $display("TEST FAILED");
    $finish;
  end

endmodule
