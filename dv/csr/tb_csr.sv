// Unit testbench of mm_csr: DRAM arbitration against an AXI slave model, and the register map.
module tb_csr;
  import mm_pkg::*;

  localparam int CLIENTS = 7;
  localparam int STATS = 23;
  localparam int JOURNAL_STATS = 2;
  localparam int KIND_STATS = 10;  // counters from 0x16C

  import "DPI-C" function longint mm_header_value(input string name);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic irq;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [MM_DRAM_ID_W-1:0] m_axi_awid;
  logic [MM_DRAM_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [MM_DRAM_DATA_W-1:0] m_axi_wdata;
  logic [MM_DRAM_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [MM_DRAM_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [MM_DRAM_ID_W-1:0] m_axi_arid;
  logic [MM_DRAM_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [MM_DRAM_ID_W-1:0] m_axi_rid;
  logic [MM_DRAM_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic ar_valid[CLIENTS];
  logic ar_ready[CLIENTS];
  dram_a_t ar[CLIENTS];
  logic r_valid[CLIENTS];
  dram_r_t r[CLIENTS];
  logic aw_valid[CLIENTS];
  logic aw_ready[CLIENTS];
  dram_a_t aw[CLIENTS];
  logic w_valid[CLIENTS];
  logic w_ready[CLIENTS];
  dram_w_t w[CLIENTS];
  logic b_valid[CLIENTS];
  dram_b_t b[CLIENTS];

  cfg_t cfg;
  logic csr_all_ready;
  logic csr_gtd_format;
  logic gtd_csr_format_done;
  logic csr_blk_format;
  logic blk_csr_format_done;
  logic csr_gc_format_busy;
  logic gc_csr_idle;
  logic ckpt_csr_settled;
  logic alloc_csr_settled;
  dram_addr_t csr_blk_bad_table_base;
  bad_count_t csr_blk_bad_table_count;
  stat_t cmd_csr_stat;
  stat_t xlt_csr_stat;
  stat_t mshr_csr_stat;
  stat_t alloc_csr_stat;
  stat_t sched_csr_stat;
  gc_stat_t gc_csr_stat;
  ckpt_stat_t ckpt_csr_stat;
  journal_seq_t ckpt_csr_fill;
  journal_seq_t csr_ckpt_reserve;
  irq_event_t cmd_csr_irq;
  irq_event_t mshr_csr_irq;
  irq_event_t gc_csr_irq;
  irq_event_t blk_csr_irq;
  irq_event_t sched_csr_irq;
  fail_stat_t fail_csr_stat;
  logic csr_rebuild_start;
  logic rebuild_csr_busy;
  logic rebuild_csr_done;
  rebuild_result_t rebuild_csr_result;
  logic fail_csr_irq;
  logic [7:0] init_done;
  logic [MM_SB_W:0] blk_csr_free_count;

  mm_csr u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .xlt_dram_ar_valid  (ar_valid[MM_CLIENT_XLT]),
      .xlt_dram_ar_ready  (ar_ready[MM_CLIENT_XLT]),
      .xlt_dram_ar        (ar[MM_CLIENT_XLT]),
      .dram_xlt_r_valid   (r_valid[MM_CLIENT_XLT]),
      .dram_xlt_r         (r[MM_CLIENT_XLT]),
      .xlt_dram_aw_valid  (aw_valid[MM_CLIENT_XLT]),
      .xlt_dram_aw_ready  (aw_ready[MM_CLIENT_XLT]),
      .xlt_dram_aw        (aw[MM_CLIENT_XLT]),
      .xlt_dram_w_valid   (w_valid[MM_CLIENT_XLT]),
      .xlt_dram_w_ready   (w_ready[MM_CLIENT_XLT]),
      .xlt_dram_w         (w[MM_CLIENT_XLT]),
      .dram_xlt_b_valid   (b_valid[MM_CLIENT_XLT]),
      .dram_xlt_b         (b[MM_CLIENT_XLT]),
      .mshr_dram_ar_valid (ar_valid[MM_CLIENT_MSHR]),
      .mshr_dram_ar_ready (ar_ready[MM_CLIENT_MSHR]),
      .mshr_dram_ar       (ar[MM_CLIENT_MSHR]),
      .dram_mshr_r_valid  (r_valid[MM_CLIENT_MSHR]),
      .dram_mshr_r        (r[MM_CLIENT_MSHR]),
      .mshr_dram_aw_valid (aw_valid[MM_CLIENT_MSHR]),
      .mshr_dram_aw_ready (aw_ready[MM_CLIENT_MSHR]),
      .mshr_dram_aw       (aw[MM_CLIENT_MSHR]),
      .mshr_dram_w_valid  (w_valid[MM_CLIENT_MSHR]),
      .mshr_dram_w_ready  (w_ready[MM_CLIENT_MSHR]),
      .mshr_dram_w        (w[MM_CLIENT_MSHR]),
      .dram_mshr_b_valid  (b_valid[MM_CLIENT_MSHR]),
      .dram_mshr_b        (b[MM_CLIENT_MSHR]),
      .gtd_dram_ar_valid  (ar_valid[MM_CLIENT_GTD]),
      .gtd_dram_ar_ready  (ar_ready[MM_CLIENT_GTD]),
      .gtd_dram_ar        (ar[MM_CLIENT_GTD]),
      .dram_gtd_r_valid   (r_valid[MM_CLIENT_GTD]),
      .dram_gtd_r         (r[MM_CLIENT_GTD]),
      .gtd_dram_aw_valid  (aw_valid[MM_CLIENT_GTD]),
      .gtd_dram_aw_ready  (aw_ready[MM_CLIENT_GTD]),
      .gtd_dram_aw        (aw[MM_CLIENT_GTD]),
      .gtd_dram_w_valid   (w_valid[MM_CLIENT_GTD]),
      .gtd_dram_w_ready   (w_ready[MM_CLIENT_GTD]),
      .gtd_dram_w         (w[MM_CLIENT_GTD]),
      .dram_gtd_b_valid   (b_valid[MM_CLIENT_GTD]),
      .dram_gtd_b         (b[MM_CLIENT_GTD]),
      .blk_dram_ar_valid  (ar_valid[MM_CLIENT_BLK]),
      .blk_dram_ar_ready  (ar_ready[MM_CLIENT_BLK]),
      .blk_dram_ar        (ar[MM_CLIENT_BLK]),
      .dram_blk_r_valid   (r_valid[MM_CLIENT_BLK]),
      .dram_blk_r         (r[MM_CLIENT_BLK]),
      .blk_dram_aw_valid  (aw_valid[MM_CLIENT_BLK]),
      .blk_dram_aw_ready  (aw_ready[MM_CLIENT_BLK]),
      .blk_dram_aw        (aw[MM_CLIENT_BLK]),
      .blk_dram_w_valid   (w_valid[MM_CLIENT_BLK]),
      .blk_dram_w_ready   (w_ready[MM_CLIENT_BLK]),
      .blk_dram_w         (w[MM_CLIENT_BLK]),
      .dram_blk_b_valid   (b_valid[MM_CLIENT_BLK]),
      .dram_blk_b         (b[MM_CLIENT_BLK]),
      .alloc_dram_ar_valid(ar_valid[MM_CLIENT_ALLOC]),
      .alloc_dram_ar_ready(ar_ready[MM_CLIENT_ALLOC]),
      .alloc_dram_ar      (ar[MM_CLIENT_ALLOC]),
      .dram_alloc_r_valid (r_valid[MM_CLIENT_ALLOC]),
      .dram_alloc_r       (r[MM_CLIENT_ALLOC]),
      .alloc_dram_aw_valid(aw_valid[MM_CLIENT_ALLOC]),
      .alloc_dram_aw_ready(aw_ready[MM_CLIENT_ALLOC]),
      .alloc_dram_aw      (aw[MM_CLIENT_ALLOC]),
      .alloc_dram_w_valid (w_valid[MM_CLIENT_ALLOC]),
      .alloc_dram_w_ready (w_ready[MM_CLIENT_ALLOC]),
      .alloc_dram_w       (w[MM_CLIENT_ALLOC]),
      .dram_alloc_b_valid (b_valid[MM_CLIENT_ALLOC]),
      .dram_alloc_b       (b[MM_CLIENT_ALLOC]),
      .gc_dram_ar_valid   (ar_valid[MM_CLIENT_GC]),
      .gc_dram_ar_ready   (ar_ready[MM_CLIENT_GC]),
      .gc_dram_ar         (ar[MM_CLIENT_GC]),
      .dram_gc_r_valid    (r_valid[MM_CLIENT_GC]),
      .dram_gc_r          (r[MM_CLIENT_GC]),
      .gc_dram_aw_valid   (aw_valid[MM_CLIENT_GC]),
      .gc_dram_aw_ready   (aw_ready[MM_CLIENT_GC]),
      .gc_dram_aw         (aw[MM_CLIENT_GC]),
      .gc_dram_w_valid    (w_valid[MM_CLIENT_GC]),
      .gc_dram_w_ready    (w_ready[MM_CLIENT_GC]),
      .gc_dram_w          (w[MM_CLIENT_GC]),
      .dram_gc_b_valid    (b_valid[MM_CLIENT_GC]),
      .dram_gc_b          (b[MM_CLIENT_GC]),
      .ckpt_dram_ar_valid (ar_valid[MM_CLIENT_CKPT]),
      .ckpt_dram_ar_ready (ar_ready[MM_CLIENT_CKPT]),
      .ckpt_dram_ar       (ar[MM_CLIENT_CKPT]),
      .dram_ckpt_r_valid  (r_valid[MM_CLIENT_CKPT]),
      .dram_ckpt_r        (r[MM_CLIENT_CKPT]),
      .ckpt_dram_aw_valid (aw_valid[MM_CLIENT_CKPT]),
      .ckpt_dram_aw_ready (aw_ready[MM_CLIENT_CKPT]),
      .ckpt_dram_aw       (aw[MM_CLIENT_CKPT]),
      .ckpt_dram_w_valid  (w_valid[MM_CLIENT_CKPT]),
      .ckpt_dram_w_ready  (w_ready[MM_CLIENT_CKPT]),
      .ckpt_dram_w        (w[MM_CLIENT_CKPT]),
      .dram_ckpt_b_valid  (b_valid[MM_CLIENT_CKPT]),
      .dram_ckpt_b        (b[MM_CLIENT_CKPT]),
      .cfg                (cfg),
      .csr_all_ready      (csr_all_ready),
      .csr_gtd_format     (csr_gtd_format),
      .gtd_csr_format_done(gtd_csr_format_done),
      .csr_blk_format     (csr_blk_format),
      .blk_csr_format_done(blk_csr_format_done),
      .csr_gc_format_busy (csr_gc_format_busy),
      .gc_csr_idle        (gc_csr_idle),
      .ckpt_csr_settled   (ckpt_csr_settled),
      .alloc_csr_settled  (alloc_csr_settled),
      .csr_blk_bad_table_base(csr_blk_bad_table_base),
      .csr_blk_bad_table_count(csr_blk_bad_table_count),
      .csr_rebuild_start  (csr_rebuild_start),
      .csr_rebuild_base   (),
      .rebuild_csr_busy   (rebuild_csr_busy),
      .rebuild_csr_done   (rebuild_csr_done),
      .rebuild_csr_result (rebuild_csr_result),
      .cmd_csr_stat       (cmd_csr_stat),
      .xlt_csr_stat       (xlt_csr_stat),
      .mshr_csr_stat      (mshr_csr_stat),
      .alloc_csr_stat     (alloc_csr_stat),
      .sched_csr_stat     (sched_csr_stat),
      .gc_csr_stat        (gc_csr_stat),
      .ckpt_csr_stat      (ckpt_csr_stat),
      .ckpt_csr_fill      (ckpt_csr_fill),
      .ckpt_csr_clearing  (1'b0),
      .xlt_csr_clearing   (1'b0),
      .csr_ckpt_reserve   (csr_ckpt_reserve),
      .cmd_csr_irq        (cmd_csr_irq),
      .mshr_csr_irq       (mshr_csr_irq),
      .gc_csr_irq         (gc_csr_irq),
      .blk_csr_irq        (blk_csr_irq),
      .sched_csr_irq      (sched_csr_irq),
      .fail_csr_stat      (fail_csr_stat),
      .fail_csr_irq       (fail_csr_irq),
      .cmd_csr_init_done  (init_done[0]),
      .xlt_csr_init_done  (init_done[1]),
      .mshr_csr_init_done (init_done[2]),
      .gtd_csr_init_done  (init_done[3]),
      .blk_csr_init_done  (init_done[4]),
      .alloc_csr_init_done(init_done[5]),
      .sched_csr_init_done(init_done[6]),
      .gc_csr_init_done   (init_done[7]),
      .blk_csr_free_count (blk_csr_free_count)
  );

  // SHARED STATE
  longint cycle;
  longint errors;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int read_budget(int client);
    case (client)
      MM_CLIENT_XLT: return MM_READS_XLT;
      MM_CLIENT_MSHR: return MM_READS_MSHR;
      MM_CLIENT_GTD: return MM_READS_GTD;
      MM_CLIENT_BLK: return MM_READS_BLK;
      MM_CLIENT_ALLOC: return MM_READS_ALLOC;
      MM_CLIENT_GC: return MM_READS_GC;
      MM_CLIENT_CKPT: return MM_READS_CKPT;
      default: return 0;
    endcase
  endfunction

  // Read data names the address and beat, so a client can tell whose data it got.
  function automatic logic [MM_DRAM_DATA_W-1:0] read_data(longint addr, int beat);
    return {8{32'(addr) ^ 32'(beat * 32'h9E37_79B9)}};
  endfunction

  function automatic logic [MM_DRAM_DATA_W-1:0] write_data(int client, int id, longint seq,
                                                           int beat);
    return {
      32'(client), 32'(id), 32'(seq), 32'(beat), 32'(seq ^ 32'h5A5A_0000), 96'(seq * 7 + beat)
    };
  endfunction

  // KNOBS
  int client_read_pct[CLIENTS];
  int client_write_pct[CLIENTS];
  int client_burst_max[CLIENTS];
  int client_read_len_max;
  int slave_r_pct;
  int slave_ar_pct;
  int slave_aw_pct;
  int slave_w_pct;
  int slave_latency_min;
  int slave_latency_max;
  int slave_error_pct;  // R beats and B responses answered SLVERR or DECERR

  // CLIENT MODELS
  typedef struct {
    longint addr;
    int len;
  } read_t;

  typedef struct {
    int id;
    longint seq;
    int len;
  } write_t;

  read_t client_reads[CLIENTS][int][$];
  int client_read_beat[CLIENTS];
  longint client_read_next[CLIENTS];
  longint client_reads_done[CLIENTS];
  write_t client_w_queue[CLIENTS][$];
  int client_w_beat[CLIENTS];
  longint client_write_seq[CLIENTS];
  int client_b_expect[CLIENTS][int];
  longint client_writes_done[CLIENTS];
  longint aw_wait_start[CLIENTS];
  longint single_write_wait_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        ar_valid[client] <= 1'b0;
        aw_valid[client] <= 1'b0;
        w_valid[client]  <= 1'b0;
      end
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        client_step(client);
      end
    end
  end

  function automatic void client_step(int client);
    // Read address
    if (ar_valid[client] && ar_ready[client]) begin
      client_reads[client][int'(ar[client].id)].push_back('{addr: longint'(ar[client].addr),
                                                          len: int'(ar[client].len)});
      ar_valid[client] <= 1'b0;
    end
    if ((!ar_valid[client] || ar_ready[client]) && chance(client_read_pct[client])) begin
      dram_a_t request;
      request.id   = MM_DRAM_LID_W'(client_read_next[client] % 128);
      request.addr = {8'(client), 32'($urandom) & 32'hFFFF_FFE0};
      request.len  = 8'($urandom_range(client_read_len_max, 0));
      client_read_next[client]++;
      ar_valid[client] <= 1'b1;
      ar[client] <= request;
    end

    // Read data
    if (r_valid[client]) begin
      int id = int'(r[client].id);
      if (!client_reads[client].exists(id) || client_reads[client][id].size() == 0) begin
        fail($sformatf("client %0d got read data for id %0d it did not ask for", client, id));
      end else begin
        read_t head = client_reads[client][id][0];
        if (r[client].data != read_data(head.addr, client_read_beat[client])) begin
          fail($sformatf(
               "client %0d id %0d beat %0d has the wrong data", client, id, client_read_beat[client]
               ));
        end
        if (r[client].last != (client_read_beat[client] == head.len)) begin
          fail($sformatf("client %0d id %0d last flag wrong", client, id));
        end
        if (r[client].last) begin
          void'(client_reads[client][id].pop_front());
          client_read_beat[client] = 0;
          client_reads_done[client]++;
        end else begin
          client_read_beat[client]++;
        end
      end
    end

    // Write address and data, data allowed ahead of its address
    if (aw_valid[client] && aw_ready[client]) begin
      aw_valid[client] <= 1'b0;
      if (client_burst_max[client] == 0 && cycle - aw_wait_start[client] > single_write_wait_max) begin
        single_write_wait_max = cycle - aw_wait_start[client];
      end
    end
    if ((!aw_valid[client] || aw_ready[client]) && chance(
            client_write_pct[client]
        ) && client_w_queue[client].size() < 4) begin
      dram_a_t request;
      int len = $urandom_range(client_burst_max[client], 0);
      if (client_burst_max[client] >= 15) len = 15;
      request.id   = MM_DRAM_LID_W'(client_write_seq[client] % 16);
      request.addr = {8'(client), 32'($urandom) & 32'hFFFF_FE00};
      request.len  = 8'(len);
      aw_valid[client] <= 1'b1;
      aw[client] <= request;
      aw_wait_start[client] = cycle;
      client_w_queue[client].push_back('{id: int'(request.id), seq: client_write_seq[client],
                                       len: len});
      client_b_expect[client][int'(request.id)]++;
      client_write_seq[client]++;
    end
    if (w_valid[client] && w_ready[client]) begin
      if (client_w_beat[client] == client_w_queue[client][0].len) begin
        void'(client_w_queue[client].pop_front());
        client_w_beat[client] = 0;
      end else begin
        client_w_beat[client]++;
      end
    end
    if (client_w_queue[client].size() != 0) begin
      write_t head = client_w_queue[client][0];
      w_valid[client] <= 1'b1;
      w[client] <= '{
          data: write_data(client, head.id, head.seq, client_w_beat[client]),
          strb: '1,
          last: client_w_beat[client] == head.len
      };
    end else begin
      w_valid[client] <= 1'b0;
    end

    // Write response
    if (b_valid[client]) begin
      int id = int'(b[client].id);
      if (!client_b_expect[client].exists(id) || client_b_expect[client][id] == 0) begin
        fail($sformatf("client %0d got a write response for id %0d it did not expect", client, id));
      end else begin
        client_b_expect[client][id]--;
        client_writes_done[client]++;
      end
    end
  endfunction

  // AXI SLAVE MODEL
  typedef struct {
    longint due;
    int id;
    longint addr;
    int len;
  } slave_read_t;

  typedef struct {
    int id;
    int len;
  } slave_write_t;

  typedef struct {
    longint due;
    int id;
  } slave_b_t;

  slave_read_t slave_reads[$];
  int slave_read_index;
  int slave_read_beat;
  slave_write_t slave_aw[$];
  int slave_w_beat;
  slave_b_t slave_b[$];
  logic [MM_DRAM_DATA_W:0] slave_w_beats[$];
  int slave_outstanding[CLIENTS];
  int slave_outstanding_max[CLIENTS];
  int slave_total;
  int slave_total_max;
  longint slave_ar_count;
  longint slave_ar_first;
  longint slave_ar_last;
  longint slave_errors_taken;

  function automatic logic [1:0] slave_response();
    return chance(slave_error_pct) ? ($urandom_range(1, 0) != 0 ? 2'b10 : 2'b11) : 2'b00;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      slave_step();
    end
  end

  function automatic void slave_step();
    if ((m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) ||
        (m_axi_bvalid && m_axi_bready && m_axi_bresp[1])) begin
      slave_errors_taken++;
    end

    // Read address
    if (m_axi_arvalid && m_axi_arready) begin
      int client = int'(m_axi_arid) >> MM_DRAM_LID_W;
      if (m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01) fail("AR size or burst wrong");
      if (client >= CLIENTS) fail("AR with an unknown client");
      slave_outstanding[client]++;
      slave_total++;
      if (slave_outstanding[client] > slave_outstanding_max[client]) begin
        slave_outstanding_max[client] = slave_outstanding[client];
      end
      if (slave_total > slave_total_max) slave_total_max = slave_total;
      if (slave_outstanding[client] > read_budget(client)) begin
        fail($sformatf("client %0d has %0d reads outstanding", client, slave_outstanding[client]));
      end
      if (slave_total > MM_DRAM_READS) fail("more reads outstanding than the port allows");
      if (slave_ar_count == 0) slave_ar_first = cycle;
      slave_ar_count++;
      slave_ar_last = cycle;
      slave_reads.push_back('{due: cycle + $urandom_range(slave_latency_max, slave_latency_min),
                            id: int'(m_axi_arid), addr: longint'(m_axi_araddr),
                            len: int'(m_axi_arlen)});
    end
    m_axi_arready <= chance(slave_ar_pct);

    // Read data, one burst at a time, reads of one id in order
    if (m_axi_rvalid && m_axi_rready) begin
      if (m_axi_rlast) begin
        int client = int'(m_axi_rid) >> MM_DRAM_LID_W;
        slave_reads.delete(slave_read_index);
        slave_read_index = -1;
        slave_read_beat  = 0;
        slave_outstanding[client]--;
        slave_total--;
      end else begin
        slave_read_beat++;
      end
    end
    if (slave_read_index < 0) begin
      foreach (slave_reads[index]) begin
        bit older_same_id = 1'b0;
        for (int older = 0; older < index; older++) begin
          if (slave_reads[older].id == slave_reads[index].id) older_same_id = 1'b1;
        end
        if (slave_reads[index].due <= cycle && !older_same_id && chance(slave_r_pct)) begin
          slave_read_index = index;
          break;
        end
      end
    end
    if (slave_read_index >= 0 && chance(slave_r_pct)) begin
      slave_read_t item = slave_reads[slave_read_index];
      m_axi_rvalid <= 1'b1;
      m_axi_rid <= MM_DRAM_ID_W'(item.id);
      m_axi_rdata <= read_data(item.addr, slave_read_beat);
      m_axi_rresp <= slave_response();
      m_axi_rlast <= slave_read_beat == item.len;
    end else begin
      m_axi_rvalid <= 1'b0;
    end

    // Write address and data
    if (m_axi_awvalid && m_axi_awready) begin
      if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01) fail("AW size or burst wrong");
      slave_aw.push_back('{id: int'(m_axi_awid), len: int'(m_axi_awlen)});
    end
    m_axi_awready <= chance(slave_aw_pct);
    // Write data may arrive before its address, so beats are matched once the address is in.
    if (m_axi_wvalid && m_axi_wready) slave_w_beats.push_back({m_axi_wlast, m_axi_wdata});
    while (slave_aw.size() != 0 && slave_w_beats.size() != 0) begin
      check_write_beat(slave_aw[0], slave_w_beats.pop_front());
    end
    m_axi_wready <= chance(slave_w_pct);

    // Write response
    m_axi_bvalid <= 1'b0;
    foreach (slave_b[index]) begin
      if (slave_b[index].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= MM_DRAM_ID_W'(slave_b[index].id);
        m_axi_bresp <= slave_response();
        slave_b.delete(index);
        break;
      end
    end
  endfunction

  function automatic void check_write_beat(slave_write_t head, logic [MM_DRAM_DATA_W:0] beat);
    int client = head.id >> MM_DRAM_LID_W;
    int id = head.id % (1 << MM_DRAM_LID_W);
    logic [MM_DRAM_DATA_W-1:0] data = beat[MM_DRAM_DATA_W-1:0];
    int data_client = int'(data[255:224]);
    int data_id = int'(data[223:192]);
    int data_beat = int'(data[159:128]);
    if (data_client != client || data_id != id) begin
      fail($sformatf(
           "write beat of client %0d id %0d landed in burst of client %0d id %0d",
           data_client,
           data_id,
           client,
           id
           ));
    end
    if (data_beat != slave_w_beat) begin
      fail($sformatf("write beat %0d arrived as beat %0d of its burst", data_beat, slave_w_beat));
    end
    if (beat[MM_DRAM_DATA_W] != (slave_w_beat == head.len)) fail("wlast on the wrong beat");
    if (slave_w_beat == head.len) begin
      void'(slave_aw.pop_front());
      slave_w_beat = 0;
      slave_b.push_back('{due: cycle + $urandom_range(slave_latency_max, 1), id: head.id});
    end else begin
      slave_w_beat++;
    end
  endfunction

  // APB DRIVER
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, output logic error);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b1;
    s_apb_paddr = addr;
    s_apb_pwdata = data;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    if (!s_apb_pready) fail("pready low");
    error = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic error);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = addr;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    if (!s_apb_pready) fail("pready low");
    data  = s_apb_prdata;
    error = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    logic error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("%s: pslverr on read of %03h", what, addr));
    if (data !== expected)
      fail($sformatf("%s: %03h reads %08h, expected %08h", what, addr, data, expected));
  endtask

  // REGISTER TABLE
  // Offsets, access types and reset values as the register map gives them. The offsets are also
  // compared with the C header.
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_CLEAR,
    ACCESS_WO,
    ACCESS_JOURNAL  // read and write, reads back the value in use (test_journal_room)
  } access_e;

  typedef struct {
    string name;
    int offset;
    access_e access;
    longint reset;
    longint mask;
  } register_t;

  register_t registers[$];
  logic [11:0] unmapped[15] = '{
      12'h01C,
      12'h07C,
      12'h0EC,
      12'h0FC,
      12'h15C,
      12'hFFC,
      12'h002,
      12'h021,
      12'h0F4,
      12'h101,
      12'h198,
      12'h25C,
      12'h298,
      12'h2FC,
      12'h300
  };
  longint stat_expect[int];
  int format_pulses_gtd;
  int format_pulses_blk;
  int rebuild_pulses;

  function automatic void add_register(string name, int offset, access_e access, longint reset,
                                       longint mask);
    registers.push_back('{name: name, offset: offset, access : access, reset: reset, mask: mask
                        });
  endfunction

  function automatic void build_table();
    string bases[7] = '{"CACHE", "DIR", "BLK", "SUMMARY", "GC", "JOURNAL", "WB"};
    string stats[STATS] = '{
        "COMMANDS",
        "PAGE_OPS",
        "MAP_HITS",
        "MAP_MISSES",
        "WRITEBACKS",
        "PROGRAMS",
        "FLASH_READS",
        "SLOTS_HOT",
        "SLOTS_COLD",
        "SLOTS_GC",
        "SLOTS_MAP",
        "ERASES",
        "GC_VICTIMS",
        "MAP_VICTIMS",
        "WEAR_SWAPS",
        "RELOCATED",
        "LOST_SWAPS",
        "MAP_RESERVE_OPENS",
        "PROG_FAILS",
        "ERASE_FAILS",
        "RETIRED",
        "REMAPS",
        "MAP_LOST"
    };
    string kind_stats[KIND_STATS] = '{
        "READ_COMMANDS",
        "WRITE_COMMANDS",
        "TRIM_COMMANDS",
        "FLUSH_COMMANDS",
        "READ_PAGES",
        "WRITE_PAGES",
        "TRIM_PAGES",
        "COALESCED",
        "UNC_READS",
        "MAP_UNC_FILLS"
    };
    add_register("ID", 'h000, ACCESS_RO, 'h4D4D_0001, 0);
    add_register("STATUS", 'h008, ACCESS_RO, 0, 0);
    add_register("IRQ_STATUS", 'h00C, ACCESS_W1C, 0, 'hFFF);
    add_register("IRQ_ENABLE", 'h010, ACCESS_RW, 0, 'hFFF);
    add_register("UNC_LPN", 'h014, ACCESS_RO, 0, 0);
    add_register("FREE_COUNT", 'h018, ACCESS_RO, 0, 0);
    for (int base = 0; base < 7; base++) begin
      add_register({bases[base], "_BASE_LO"}, 'h020 + base * 8, ACCESS_RW, 0, 'hFFFF_FFFF);
      add_register({bases[base], "_BASE_HI"}, 'h024 + base * 8, ACCESS_RW, 0, 'hFF);
    end
    add_register("WB_SLOTS", 'h058, ACCESS_RW, 0, 'h7FFF_FFFF);
    add_register("COLD_PAGES", 'h05C, ACCESS_RW, 32, 'hFFFF);
    add_register("PAD_TIMEOUT", 'h060, ACCESS_RW, 4096, 'hFFFF);
    add_register("DIRTY_WAYS", 'h064, ACCESS_RW, 8, 'h1F);
    add_register("FREE_LOW", 'h068, ACCESS_RW, 8, 'h1FFF);
    add_register("FREE_CRITICAL", 'h06C, ACCESS_RW, 6, 'h1FFF);
    add_register("DIE_CAP", 'h070, ACCESS_RW, 2, 'hF);
    add_register("WEAR_THRESHOLD", 'h074, ACCESS_RW, 64, 'hFFFF);
    add_register("CACHE_LIMIT", 'h078, ACCESS_RW, 'h1F10, 'h1F1F);
    add_register("BAD_TABLE_BASE_LO", 'h080, ACCESS_RW, 0, 'hFFFF_FFFF);
    add_register("BAD_TABLE_BASE_HI", 'h084, ACCESS_RW, 0, 'hFF);
    add_register("BAD_TABLE_COUNT", 'h08C, ACCESS_RW, 0, 'hFF_FFFF);
    add_register("JOURNAL_SIZE", 'h090, ACCESS_JOURNAL, 'h20_0000, 'hFF_FFE0);
    add_register("JOURNAL_HIGH", 'h094, ACCESS_JOURNAL, 65024, 'hF_FFFF);
    add_register("CKPT_CLOSES", 'h098, ACCESS_JOURNAL, 16, 'hFFFF);
    add_register("JOURNAL_FILL", 'h168, ACCESS_RO, 0, 0);
    add_register("SPARE_LIMIT", 'h088, ACCESS_RW, 'h1FFF, 'h1FFF);
    add_register("REBUILD_RESULT", 'h0A0, ACCESS_RO, 0, 0);
    add_register("REBUILD_BASE_LO", 'h0A4, ACCESS_RW, 0, 'hFFFF_FFFF);
    add_register("REBUILD_BASE_HI", 'h0A8, ACCESS_RW, 0, 'hFF);
    for (int stat = 0; stat < STATS; stat++) begin
      add_register({"STAT_", stats[stat]}, 'h100 + stat * 4, ACCESS_CLEAR, 0, 0);
    end
    add_register("STAT_CHECKPOINTS", 'h160, ACCESS_CLEAR, 0, 0);
    add_register("STAT_JOURNAL_RECORDS", 'h164, ACCESS_CLEAR, 0, 0);
    for (int stat = 0; stat < KIND_STATS; stat++) begin
      add_register({"STAT_", kind_stats[stat]}, 'h16C + stat * 4, ACCESS_CLEAR, 0, 0);
    end
    add_register("SPARES_LEFT", 'h194, ACCESS_RO, 0, 0);
    add_register("STAT_SNAPSHOT", 'h0F0, ACCESS_WO, 0, 0);
  endfunction

  function automatic int header_offset(string name);
    longint value = mm_header_value(name);
    if (value < 0) fail($sformatf("register %s missing from the header", name));
    return int'(value);
  endfunction

  // JOURNAL ROOM
  // Model of the values in use: the reserve R is one record per way in use plus 512, the journal in
  // use holds at least R + 256 records rounded up to an even count, JOURNAL_HIGH in use is at most
  // the record count minus R, and CKPT_CLOSES of 0 is stored as 1.
  localparam longint CACHE_SETS = MM_CACHE_SLOTS / MM_CACHE_WAYS;
  longint written_size;
  longint written_high;
  longint written_ways;
  longint written_set_bits;

  function automatic longint model_reserve();
    longint ways = (written_ways == 0 || written_ways > MM_CACHE_WAYS) ? MM_CACHE_WAYS :
        written_ways;
    longint sets = written_set_bits >= $clog2(CACHE_SETS) ? CACHE_SETS : 1 << written_set_bits;
    return ways * sets + 512;
  endfunction

  function automatic longint model_size();
    longint floor_records = model_reserve() + 256;
    if (floor_records % 2 != 0) floor_records++;
    return written_size < floor_records * 16 ? floor_records * 16 : written_size;
  endfunction

  function automatic longint model_high();
    longint ceiling = model_size() / 16 - model_reserve();
    return written_high > ceiling ? ceiling : written_high;
  endfunction

  task automatic check_journal_room(string what);
    logic [31:0] data;
    logic error;
    repeat (2) @(negedge clk);
    apb_read(12'(header_offset("JOURNAL_SIZE")), data, error);
    if (longint'(data) != model_size()) begin
      fail($sformatf("%s: JOURNAL_SIZE reads %0d, expected %0d", what, data, model_size()));
    end
    apb_read(12'(header_offset("JOURNAL_HIGH")), data, error);
    if (longint'(data) != model_high()) begin
      fail($sformatf("%s: JOURNAL_HIGH reads %0d, expected %0d", what, data, model_high()));
    end
    if (longint'(cfg.journal_size) != model_size() || longint'(cfg.journal_high) != model_high()) begin
      fail($sformatf("%s: configuration size %0d high %0d, expected %0d and %0d", what,
                     cfg.journal_size, cfg.journal_high, model_size(), model_high()));
    end
    if (longint'(csr_ckpt_reserve) != model_reserve()) begin
      fail($sformatf("%s: reserve %0d, expected %0d", what, csr_ckpt_reserve, model_reserve()));
    end
  endtask

  task automatic write_journal_register(string name, longint value);
    logic error;
    apb_write(12'(header_offset(name)), 32'(value), error);
    if (error) fail($sformatf("pslverr on write of %s", name));
    case (name)
      "JOURNAL_SIZE": written_size = value & 'hFF_FFE0;
      "JOURNAL_HIGH": written_high = value & 'hF_FFFF;
      default: begin
        written_ways = value & 'h1F;
        written_set_bits = (value >> 8) & 'h1F;
      end
    endcase
  endtask

  task automatic test_journal_room();
    logic [31:0] data;
    logic error;
    written_size = 'h20_0000;
    written_high = 65024;
    write_journal_register("CACHE_LIMIT", 'h1F10);
    check_journal_room("reset values");

    // Directed: a small journal is raised, a high watermark above it is lowered, and a smaller
    // cache frees both again
    write_journal_register("JOURNAL_SIZE", 2048);
    check_journal_room("small journal");
    write_journal_register("JOURNAL_HIGH", 'hF_FFFF);
    check_journal_room("high watermark past the journal");
    write_journal_register("CACHE_LIMIT", 'h0301);
    check_journal_room("one way in eight sets");
    write_journal_register("CACHE_LIMIT", 'h0000);
    check_journal_room("ways field 0");
    write_journal_register("CACHE_LIMIT", 'h0403);
    check_journal_room("three ways in 16 sets");

    // Random writes in any order
    for (int step = 0; step < 300; step++) begin
      case ($urandom_range(0, 2))
        0: write_journal_register("JOURNAL_SIZE", $urandom_range(0, 'hFF_FFFF));
        1: write_journal_register("JOURNAL_HIGH", $urandom_range(0, 'hF_FFFF));
        default: write_journal_register("CACHE_LIMIT", $urandom_range(0, 'h1F1F));
      endcase
      check_journal_room($sformatf("random write %0d", step));
    end

    // CKPT_CLOSES keeps what was written, except 0
    apb_write(12'(header_offset("CKPT_CLOSES")), 32'h0, error);
    expect_read(12'(header_offset("CKPT_CLOSES")), 32'd1, "CKPT_CLOSES written 0");
    if (cfg.ckpt_closes != 16'd1) fail("cfg.ckpt_closes does not read 1 after a write of 0");
    apb_write(12'(header_offset("CKPT_CLOSES")), 32'h1_2345, error);
    expect_read(12'(header_offset("CKPT_CLOSES")), 32'h2345, "CKPT_CLOSES pattern");
    apb_write(12'(header_offset("CACHE_LIMIT")), 32'h1F10, error);
    apb_read(12'(header_offset("CACHE_LIMIT")), data, error);
  endtask

  // EVERY WORD OFFSET
  // Each of the 1,024 word offsets is read, and an unmapped one is also written with all ones. A
  // mapped offset answers without pslverr, an unmapped one with pslverr and 0, and afterwards every
  // writable register must still hold its value.
  function automatic bit offset_mapped(int offset);
    foreach (registers[index]) begin
      if (registers[index].offset == offset) return 1;
      if (registers[index].access == ACCESS_CLEAR || registers[index].name == "JOURNAL_FILL" ||
          registers[index].name == "SPARES_LEFT") begin
        if (registers[index].offset + 'h100 == offset) return 1;
      end
    end
    return offset == 'h004 || offset == 'h09C;
  endfunction

  task automatic sweep_offsets();
    logic [31:0] held[int];
    logic [31:0] data;
    logic error;
    int mapped;
    mapped = 0;
    foreach (registers[index]) begin
      if (registers[index].access inside {ACCESS_RW, ACCESS_JOURNAL}) begin
        apb_read(12'(registers[index].offset), data, error);
        held[index] = data;
      end
    end
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      apb_read(12'(offset), data, error);
      if (offset_mapped(offset)) begin
        mapped++;
        if (error) fail($sformatf("pslverr on a read of mapped offset %03h", offset));
      end else begin
        if (!error || data != 0) begin
          fail($sformatf("unmapped %03h reads %08h with pslverr %0d", offset, data, error));
        end
        apb_write(12'(offset), 32'hFFFF_FFFF, error);
        if (!error) fail($sformatf("write to unmapped %03h without pslverr", offset));
      end
    end
    foreach (held[index]) begin
      apb_read(12'(registers[index].offset), data, error);
      if (data != held[index]) begin
        fail($sformatf("%s changed from %08h to %08h across writes to unmapped offsets",
                       registers[index].name, held[index], data));
      end
    end
    $display("COVER %0d word offsets swept, %0d of them mapped", 'h1000 / 4, mapped);
    // 42 registers below 0x100, 37 statistics and their copies
    if (mapped != 42 + 2 * 37) fail($sformatf("%0d mapped offsets in the sweep", mapped));
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic error;
    logic [31:0] pattern;
    build_table();

    // Header against the table
    foreach (registers[index]) begin
      if (header_offset(registers[index].name) != registers[index].offset) begin
        fail($sformatf(
             "header puts %s at %03h, the map at %03h",
             registers[index].name,
             header_offset(
                 registers[index].name
             ),
             registers[index].offset
             ));
      end
    end
    if (header_offset("CTRL") != 'h004) fail("header CTRL offset wrong");
    if (mm_header_value("ID_VALUE") != 'h4D4D_0001) fail("header ID value wrong");
    if (mm_header_value("CTRL_ENABLE") != 1 || mm_header_value("CTRL_FORMAT") != 2) begin
      fail("header CTRL bits wrong");
    end
    if (mm_header_value(
            "STATUS_INIT_DONE"
        ) != 1 || mm_header_value(
            "STATUS_FORMAT_BUSY"
        ) != 2 || mm_header_value(
            "STATUS_FORMAT_DONE"
        ) != 4 || mm_header_value(
            "STATUS_READY"
        ) != 8) begin
      fail("header STATUS bits wrong");
    end
    if (mm_header_value(
            "IRQ_POOL_EMPTY"
        ) != 1 || mm_header_value(
            "IRQ_READ_UNC"
        ) != 2 || mm_header_value(
            "IRQ_MAP_UNC"
        ) != 4 || mm_header_value(
            "IRQ_PROGRAM_FAIL"
        ) != 8 || mm_header_value(
            "IRQ_ERASE_FAIL"
        ) != 16 || mm_header_value(
            "IRQ_SPARES_OUT"
        ) != 32) begin
      fail("header IRQ bits wrong");
    end
    foreach (registers[index]) begin
      string name = registers[index].name;
      if ((registers[index].access == ACCESS_RW || registers[index].access == ACCESS_JOURNAL) &&
          registers[index].reset != 0 && mm_header_value(
              {name, "_RESET"}
          ) != registers[index].reset) begin
        fail($sformatf("header reset value of %s wrong", name));
      end
    end

    // Reset values, read through the header offsets
    foreach (registers[index]) begin
      expect_read(12'(header_offset(registers[index].name)), 32'(registers[index].reset), {
                  "reset ", registers[index].name});
    end
    expect_read(12'(header_offset("CTRL")), 0, "reset CTRL");

    // Access types
    foreach (registers[index]) begin
      int offset = header_offset(registers[index].name);
      case (registers[index].access)
        ACCESS_RW: begin
          apb_write(12'(offset), 32'hFFFF_FFFF, error);
          if (error) fail($sformatf("pslverr on write of %s", registers[index].name));
          expect_read(12'(offset), 32'(registers[index].mask), {"ones ", registers[index].name});
          pattern = $urandom;
          apb_write(12'(offset), pattern, error);
          expect_read(12'(offset), pattern & 32'(registers[index].mask), {
                      "pattern ", registers[index].name});
        end
        ACCESS_RO: begin
          apb_read(12'(offset), data, error);
          apb_write(12'(offset), ~data, error);
          if (!error) fail($sformatf("write to read-only %s without pslverr", registers[index].name));
          expect_read(12'(offset), data, {"read-only ", registers[index].name});
        end
        default: ;
      endcase
    end

    test_journal_room();

    // Configuration outputs follow the registers
    apb_write(12'(header_offset("DIR_BASE_LO")), 32'h1234_5000, error);
    apb_write(12'(header_offset("DIR_BASE_HI")), 32'h0000_00AB, error);
    apb_write(12'(header_offset("WB_SLOTS")), 32'd4096, error);
    apb_write(12'(header_offset("FREE_CRITICAL")), 32'd7, error);
    @(negedge clk);
    if (cfg.dir_base != 40'hAB_1234_5000) fail("cfg.dir_base does not follow the registers");
    if (cfg.wb_slots != 31'd4096) fail("cfg.wb_slots does not follow the register");
    if (cfg.free_critical != 13'd7) fail("cfg.free_critical does not follow the register");

    // Unmapped addresses
    foreach (unmapped[index]) begin
      apb_read(unmapped[index], data, error);
      if (!error || data != 0)
        fail($sformatf("unmapped %03h: pslverr %0d data %08h", unmapped[index], error, data));
      apb_write(unmapped[index], 32'hFFFF_FFFF, error);
      if (!error) fail($sformatf("write to unmapped %03h without pslverr", unmapped[index]));
    end

    sweep_offsets();

    // Statistics counters
    pulse_stats(37);
    foreach (registers[index]) begin
      if (registers[index].access == ACCESS_CLEAR) begin
        expect_read(12'(header_offset(registers[index].name)), 32'(stat_expect[index]), {
                    "count ", registers[index].name});
        apb_write(12'(header_offset(registers[index].name)), 32'h0, error);
        expect_read(12'(header_offset(registers[index].name)), 0, {"cleared ", registers[index].name
                    });
      end
    end

    // Interrupts
    apb_write(12'(header_offset("IRQ_ENABLE")), 32'h0, error);
    apb_write(12'(header_offset("IRQ_STATUS")), 32'hFFF, error);
    expect_read(12'(header_offset("IRQ_STATUS")), 0, "irq cleared");
    @(negedge clk);
    blk_csr_irq.pool_empty = 1'b1;
    sched_csr_irq.erase_fail = 1'b1;
    cmd_csr_irq.read_unc = 1'b1;
    cmd_csr_irq.read_unc_lpn = 31'h6543_2101;
    @(negedge clk);
    blk_csr_irq   = '0;
    sched_csr_irq = '0;
    cmd_csr_irq   = '0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h13, "irq status");
    expect_read(12'(header_offset("UNC_LPN")), 32'h6543_2101, "unc lpn");
    repeat (3) @(negedge clk);
    if (irq) fail("irq raised with every source disabled");
    apb_write(12'(header_offset("IRQ_ENABLE")), 32'h10, error);
    repeat (3) @(negedge clk);
    if (!irq) fail("irq low with erase_fail pending and enabled");
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h10, error);
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h03, "irq after one clear");
    repeat (3) @(negedge clk);
    if (irq) fail("irq high after its source was cleared");
    mshr_csr_irq.map_unc = 1'b1;
    sched_csr_irq.program_fail = 1'b1;
    @(negedge clk);
    mshr_csr_irq  = '0;
    sched_csr_irq = '0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h0F, "irq map and program");
    ckpt_csr_stat.full = 1'b1;
    @(negedge clk);
    ckpt_csr_stat = '0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h4F, "irq journal full");
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h40, error);
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h0F, "irq after the journal clear");
    if (mm_header_value("IRQ_JOURNAL_FULL") != 'h40) fail("header journal IRQ bit wrong");

    // A GC read logs its LPN and raises bit 1 alone, a host read in the same cycle wins, and a lost
    // map page raises bit 10 alone
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h7F, error);
    @(negedge clk);
    gc_csr_irq.read_unc = 1'b1;
    gc_csr_irq.read_unc_lpn = 31'h1234_5677;
    @(negedge clk);
    gc_csr_irq = '0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h02, "irq after a GC read");
    expect_read(12'(header_offset("UNC_LPN")), 32'h1234_5677, "unc lpn of a GC read");
    @(negedge clk);
    gc_csr_irq.read_unc = 1'b1;
    gc_csr_irq.read_unc_lpn = 31'h0000_0042;
    cmd_csr_irq.read_unc = 1'b1;
    cmd_csr_irq.read_unc_lpn = 31'h0000_0777;
    @(negedge clk);
    gc_csr_irq  = '0;
    cmd_csr_irq = '0;
    expect_read(12'(header_offset("UNC_LPN")), 32'h0000_0777, "unc lpn of a tie");
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h7F, error);
    @(negedge clk);
    gc_csr_irq.map_unc = 1'b1;
    @(negedge clk);
    gc_csr_irq = '0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h400, "irq after a lost map page");
    expect_read(12'(header_offset("UNC_LPN")), 32'h0000_0777, "unc lpn kept by a lost map page");
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h400, error);
    // Back to the four low bits that the checks below start from
    @(negedge clk);
    blk_csr_irq.pool_empty = 1'b1;
    gc_csr_irq.read_unc = 1'b1;
    gc_csr_irq.read_unc_lpn = 31'h0000_0777;
    mshr_csr_irq.map_unc = 1'b1;
    sched_csr_irq.program_fail = 1'b1;
    @(negedge clk);
    blk_csr_irq   = '0;
    gc_csr_irq    = '0;
    mshr_csr_irq  = '0;
    sched_csr_irq = '0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h0F, "irq restored");

    // Journal fill
    ckpt_csr_fill = journal_seq_t'(20'h8_1234);
    expect_read(12'(header_offset("JOURNAL_FILL")), 32'h8_1234, "journal fill");
    ckpt_csr_fill = '0;
    fail_csr_irq = 1'b1;
    @(negedge clk);
    fail_csr_irq = 1'b0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h2F, "irq spares");
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h20, error);
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h0F, "irq after the spares clear");
    fail_csr_stat.retired = 1'b1;
    @(negedge clk);
    fail_csr_stat.retired = 1'b0;
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h20F, "irq retired");
    apb_write(12'(header_offset("IRQ_STATUS")), 32'h200, error);
    expect_read(12'(header_offset("IRQ_STATUS")), 32'h0F, "irq after the retired clear");

    // Free count
    blk_csr_free_count = 13'h1ABC;
    expect_read(12'(header_offset("FREE_COUNT")), 32'h1ABC, "free count");

    test_bad_blocks();

    // Format, status and ready
    expect_read(12'(header_offset("STATUS")), 0, "status before init");
    init_done = 8'h7F;
    expect_read(12'(header_offset("STATUS")), 0, "status without the GC sweep");
    init_done = 8'h80;
    expect_read(12'(header_offset("STATUS")), 0, "status with the GC sweep only");
    init_done = '1;
    expect_read(12'(header_offset("STATUS")), 32'h1, "status after init");

    // The request waits while GC is busy, with format busy set
    gc_csr_idle = 1'b0;
    apb_write(12'(header_offset("CTRL")), 32'h2, error);
    repeat (20) @(negedge clk);
    if (format_pulses_gtd != 0 || format_pulses_blk != 0) fail("format pulsed while GC is busy");
    if (!csr_gc_format_busy) fail("GC not held while the format waits");
    expect_read(12'(header_offset("STATUS")), 32'h3, "format busy while GC is busy");
    ckpt_csr_settled = 1'b0;
    gc_csr_idle = 1'b1;
    repeat (20) @(negedge clk);
    if (format_pulses_gtd != 0 || format_pulses_blk != 0) fail("format pulsed while mm_ckpt waits");
    alloc_csr_settled = 1'b0;
    ckpt_csr_settled = 1'b1;
    repeat (20) @(negedge clk);
    if (format_pulses_gtd != 0 || format_pulses_blk != 0) fail("format pulsed while mm_alloc waits");
    alloc_csr_settled = 1'b1;
    repeat (2) @(negedge clk);
    if (format_pulses_gtd != 1 || format_pulses_blk != 1) fail("format start not pulsed once");
    expect_read(12'(header_offset("CTRL")), 0, "CTRL.format reads 0");
    expect_read(12'(header_offset("STATUS")), 32'h3, "format busy");
    apb_write(12'(header_offset("CTRL")), 32'h3, error);
    repeat (2) @(negedge clk);
    if (format_pulses_gtd != 1) fail("format restarted while busy");
    if (csr_all_ready) fail("ready while format busy");
    @(negedge clk);
    gtd_csr_format_done = 1'b1;
    @(negedge clk);
    gtd_csr_format_done = 1'b0;
    expect_read(12'(header_offset("STATUS")), 32'h3, "busy until both units finish");
    @(negedge clk);
    blk_csr_format_done = 1'b1;
    @(negedge clk);
    blk_csr_format_done = 1'b0;
    expect_read(12'(header_offset("STATUS")), 32'hD, "format done and ready");
    if (!csr_all_ready) fail("not ready after format with enable set");
    if (csr_gc_format_busy) fail("GC still held after format done");
    apb_write(12'(header_offset("CTRL")), 32'h0, error);
    expect_read(12'(header_offset("STATUS")), 32'h5, "disabled, done stays");
    if (csr_all_ready) fail("ready with enable clear");

    // Bit 2 is taken with bit 1 only, and holds until the next format starts
    if (cfg.format_keep) fail("cfg.format_keep set by a format without CTRL bit 2");
    apb_write(12'(header_offset("CTRL")), 32'h4, error);
    repeat (2) @(negedge clk);
    if (format_pulses_blk != 1 || cfg.format_keep) fail("CTRL bit 2 alone started a keep format");
    apb_write(12'(header_offset("CTRL")), 32'h6, error);
    repeat (2) @(negedge clk);
    if (format_pulses_blk != 2 || !cfg.format_keep) fail("CTRL bits 1 and 2 did not start a keep format");
    expect_read(12'(header_offset("CTRL")), 0, "CTRL bit 2 reads 0");
    gtd_csr_format_done = 1'b1;
    blk_csr_format_done = 1'b1;
    @(negedge clk);
    gtd_csr_format_done = 1'b0;
    blk_csr_format_done = 1'b0;
    expect_read(12'(header_offset("STATUS")), 32'h5, "keep format done");
    if (!cfg.format_keep) fail("cfg.format_keep cleared before the next format");
    init_done[3] = 1'b0;
    apb_write(12'(header_offset("CTRL")), 32'h1, error);
    expect_read(12'(header_offset("STATUS")), 32'h4, "one unit not swept");
    if (csr_all_ready) fail("ready with a unit not swept");
  endtask

  // Bad-block table: the base and count registers reach mm_blk unchanged, and the header agrees
  // with the entry layout of the package
  task automatic test_bad_blocks();
    logic error;
    logic [31:0] base_low;
    logic [7:0] base_high;
    logic [31:0] count;
    if (mm_header_value("BAD_BLOCK_SB_SHIFT") != 10 || mm_header_value("BAD_BLOCK_DIE_SHIFT") != 2)
      fail("header bad-block entry fields wrong");
    if (mm_header_value("BAD_BLOCK_BYTES") != 4) fail("header bad-block entry size wrong");
    if (mm_header_value("BAD_BLOCK_MASK") != (longint'(1) << $bits(blk_remap_t)) - 1)
      fail("header bad-block entry mask differs from the package");
    if (mm_header_value("BAD_TABLE_COUNT_MASK") != (longint'(1) << MM_BAD_TABLE_COUNT_W) - 1)
      fail("header bad-block table count mask differs from the package");
    repeat (8) begin
      base_low = $urandom;
      base_high = 8'($urandom);
      count = $urandom;
      apb_write(12'(header_offset("BAD_TABLE_BASE_LO")), base_low, error);
      apb_write(12'(header_offset("BAD_TABLE_BASE_HI")), 32'(base_high), error);
      apb_write(12'(header_offset("BAD_TABLE_COUNT")), count, error);
      if (error) fail("bad-block table register write refused");
      @(negedge clk);
      if (csr_blk_bad_table_base != {base_high, base_low}) begin
        fail($sformatf("bad-block table base %h reached mm_blk, written %h", csr_blk_bad_table_base,
                       {base_high, base_low}));
      end
      if (csr_blk_bad_table_count != count[MM_BAD_TABLE_COUNT_W-1:0]) begin
        fail($sformatf("bad-block table count %0d reached mm_blk, written %0d",
                       csr_blk_bad_table_count, count[MM_BAD_TABLE_COUNT_W-1:0]));
      end
    end
  endtask


  always @(posedge clk) begin
    if (rst_n && csr_gtd_format) format_pulses_gtd++;
    if (rst_n && csr_blk_format) format_pulses_blk++;
    if (rst_n && csr_rebuild_start) rebuild_pulses++;
  end

  // Pulses every statistics source and keeps the expected count per register row.
  task automatic pulse_stats(int rounds);
    int first = -1;
    foreach (registers[index]) begin
      if (registers[index].access == ACCESS_CLEAR && first < 0) first = index;
    end
    for (int index = 0; index < STATS + JOURNAL_STATS + KIND_STATS; index++) begin
      stat_expect[first+index] = 0;
    end
    for (int round = 0; round < rounds; round++) begin
      stream_e stream = stream_e'($urandom_range(3, 0));
      int slots = $urandom_range(16, 0);
      @(negedge clk);
      cmd_csr_stat = '0;
      xlt_csr_stat = '0;
      mshr_csr_stat = '0;
      alloc_csr_stat = '0;
      sched_csr_stat = '0;
      gc_csr_stat = '0;
      fail_csr_stat = '0;
      cmd_csr_stat.command = chance(50);
      cmd_csr_stat.page_op = chance(50);
      xlt_csr_stat.map_hit = chance(50);
      xlt_csr_stat.map_miss = chance(50);
      mshr_csr_stat.writeback = chance(50);
      alloc_csr_stat.programmed = chance(50);
      alloc_csr_stat.slots = 5'(slots);
      alloc_csr_stat.slots_stream = stream;
      sched_csr_stat.flash_read = chance(50);
      gc_csr_stat.erase = chance(50);
      gc_csr_stat.victim = chance(50);
      gc_csr_stat.map_victim = chance(50);
      gc_csr_stat.wear_swap = chance(50);
      gc_csr_stat.relocated = chance(50);
      gc_csr_stat.lost_swap = chance(50);
      gc_csr_stat.map_reserve_open = chance(50);
      gc_csr_stat.map_lost = chance(50);
      ckpt_csr_stat = '0;
      ckpt_csr_stat.checkpoint = chance(50);
      ckpt_csr_stat.record = chance(50);
      stat_expect[first+STATS] += ckpt_csr_stat.checkpoint;
      stat_expect[first+STATS+1] += ckpt_csr_stat.record;
      fail_csr_stat.prog_fail = chance(50);
      fail_csr_stat.erase_fail = chance(50);
      fail_csr_stat.retired = chance(50);
      fail_csr_stat.remap = chance(50);
      stat_expect[first+0] += cmd_csr_stat.command;
      stat_expect[first+1] += cmd_csr_stat.page_op;
      stat_expect[first+2] += xlt_csr_stat.map_hit;
      stat_expect[first+3] += xlt_csr_stat.map_miss;
      stat_expect[first+4] += mshr_csr_stat.writeback;
      stat_expect[first+5] += alloc_csr_stat.programmed;
      stat_expect[first+6] += sched_csr_stat.flash_read;
      if (alloc_csr_stat.programmed) stat_expect[first+7+int'(stream)] += slots;
      stat_expect[first+11] += gc_csr_stat.erase;
      stat_expect[first+12] += gc_csr_stat.victim;
      stat_expect[first+13] += gc_csr_stat.map_victim;
      stat_expect[first+14] += gc_csr_stat.wear_swap;
      stat_expect[first+15] += gc_csr_stat.relocated;
      stat_expect[first+16] += gc_csr_stat.lost_swap;
      stat_expect[first+17] += gc_csr_stat.map_reserve_open;
      stat_expect[first+18] += fail_csr_stat.prog_fail;
      stat_expect[first+19] += fail_csr_stat.erase_fail;
      stat_expect[first+20] += fail_csr_stat.retired;
      stat_expect[first+21] += fail_csr_stat.remap;
      stat_expect[first+22] += gc_csr_stat.map_lost;
      cmd_csr_stat.read_command = chance(50);
      cmd_csr_stat.write_command = chance(50);
      cmd_csr_stat.trim_command = chance(50);
      cmd_csr_stat.flush_command = chance(50);
      cmd_csr_stat.read_page = chance(50);
      cmd_csr_stat.write_page = chance(50);
      cmd_csr_stat.trim_page = chance(50);
      xlt_csr_stat.coalesced = chance(50);
      cmd_csr_irq = '0;
      gc_csr_irq = '0;
      mshr_csr_irq = '0;
      cmd_csr_irq.read_unc = chance(50);
      gc_csr_irq.read_unc = chance(50);
      mshr_csr_irq.map_unc = chance(50);
      stat_expect[first+25] += cmd_csr_stat.read_command;
      stat_expect[first+26] += cmd_csr_stat.write_command;
      stat_expect[first+27] += cmd_csr_stat.trim_command;
      stat_expect[first+28] += cmd_csr_stat.flush_command;
      stat_expect[first+29] += cmd_csr_stat.read_page;
      stat_expect[first+30] += cmd_csr_stat.write_page;
      stat_expect[first+31] += cmd_csr_stat.trim_page;
      stat_expect[first+32] += xlt_csr_stat.coalesced;
      stat_expect[first+33] += cmd_csr_irq.read_unc + gc_csr_irq.read_unc;
      stat_expect[first+34] += mshr_csr_irq.map_unc;
    end
    @(negedge clk);
    cmd_csr_stat   = '0;
    xlt_csr_stat   = '0;
    mshr_csr_stat  = '0;
    alloc_csr_stat = '0;
    sched_csr_stat = '0;
    gc_csr_stat    = '0;
    ckpt_csr_stat  = '0;
    fail_csr_stat  = '0;
    cmd_csr_irq    = '0;
    gc_csr_irq     = '0;
    mshr_csr_irq   = '0;
  endtask

  // STATISTICS AND SNAPSHOT
  function automatic logic [11:0] snap(string name);
    return 12'(header_offset(name) + int'(mm_header_value("SNAP_OFFSET")));
  endfunction

  task automatic settle();
    repeat (4) @(negedge clk);
  endtask

  task automatic write_snapshot(logic [31:0] value);
    logic error;
    apb_write(12'(header_offset("STAT_SNAPSHOT")), value, error);
    if (error) fail("pslverr on a write of STAT_SNAPSHOT");
  endtask

  task automatic pulse_commands(int count);
    repeat (count) begin
      @(negedge clk);
      cmd_csr_stat.command = 1'b1;
    end
    @(negedge clk);
    cmd_csr_stat.command = 1'b0;
  endtask

  task automatic test_stats();
    logic [31:0] data;
    logic error;
    longint total;
    longint counted;
    bit pulsing;

    if (header_offset("STAT_SNAPSHOT") != 'h0F0 || mm_header_value("SNAP_OFFSET") != 'h100 ||
        mm_header_value("STAT_SNAPSHOT_COPY") != 1 || mm_header_value("STAT_SNAPSHOT_CLEAR") != 2)
      fail("header snapshot values wrong");
    expect_read(12'(header_offset("STAT_SNAPSHOT")), 0, "STAT_SNAPSHOT reads 0");

    // Copies read 0 after reset and follow a snapshot
    expect_read(snap("STAT_COMMANDS"), 0, "snapshot after reset");
    pulse_commands(5);
    @(negedge clk);
    alloc_csr_stat.programmed = 1'b1;
    alloc_csr_stat.slots = 5'd16;
    alloc_csr_stat.slots_stream = STREAM_GC;
    cmd_csr_irq.read_unc = 1'b1;
    gc_csr_irq.read_unc = 1'b1;
    @(negedge clk);
    alloc_csr_stat = '0;
    cmd_csr_irq = '0;
    gc_csr_irq = '0;
    ckpt_csr_fill = journal_seq_t'(20'h1_2345);
    fail_csr_stat.spares_left = 13'd77;
    settle();
    write_snapshot(32'h1);
    ckpt_csr_fill = journal_seq_t'(20'h0_0042);
    fail_csr_stat.spares_left = 13'd76;
    pulse_commands(2);
    settle();
    expect_read(snap("STAT_COMMANDS"), 5, "snapshot of COMMANDS");
    expect_read(12'(header_offset("STAT_COMMANDS")), 7, "live COMMANDS after the snapshot");
    expect_read(snap("STAT_SLOTS_GC"), 16, "snapshot of 16 GC slots in one cycle");
    expect_read(snap("STAT_PROGRAMS"), 1, "snapshot of PROGRAMS");
    expect_read(snap("STAT_UNC_READS"), 2, "snapshot of two uncorrectable reads in one cycle");
    expect_read(snap("JOURNAL_FILL"), 32'h1_2345, "snapshot of JOURNAL_FILL");
    expect_read(snap("SPARES_LEFT"), 77, "snapshot of SPARES_LEFT");
    expect_read(12'(header_offset("JOURNAL_FILL")), 32'h42, "live JOURNAL_FILL");
    expect_read(12'(header_offset("SPARES_LEFT")), 76, "live SPARES_LEFT");

    // A copy is read-only and a write of neither bit does nothing
    apb_write(snap("STAT_COMMANDS"), 32'h0, error);
    if (!error) fail("write to a snapshot copy without pslverr");
    expect_read(snap("STAT_COMMANDS"), 5, "snapshot copy after a write");
    write_snapshot(32'hFFFF_FFFC);
    expect_read(snap("STAT_COMMANDS"), 5, "snapshot after a write of neither bit");
    expect_read(12'(header_offset("STAT_COMMANDS")), 7, "live COMMANDS after a write of neither bit");

    // Clear alone leaves the copies and the levels
    write_snapshot(32'h2);
    expect_read(12'(header_offset("STAT_COMMANDS")), 0, "COMMANDS after a clear");
    expect_read(12'(header_offset("STAT_SLOTS_GC")), 0, "SLOTS_GC after a clear");
    expect_read(snap("STAT_COMMANDS"), 5, "snapshot kept by a clear");
    expect_read(12'(header_offset("JOURNAL_FILL")), 32'h42, "JOURNAL_FILL kept by a clear");
    expect_read(12'(header_offset("SPARES_LEFT")), 76, "SPARES_LEFT kept by a clear");

    // Snapshots with clear under an event in every cycle add up to the total
    total = 0;
    counted = 0;
    pulsing = 1'b1;
    fork
      begin
        while (pulsing) begin
          @(negedge clk);
          cmd_csr_stat.command = chance(70);
          xlt_csr_stat.coalesced = cmd_csr_stat.command;
          total += cmd_csr_stat.command;
        end
        @(negedge clk);
        cmd_csr_stat = '0;
        xlt_csr_stat = '0;
      end
      begin
        repeat (12) begin
          repeat ($urandom_range(1, 20)) @(negedge clk);
          write_snapshot(32'h3);
          apb_read(snap("STAT_COMMANDS"), data, error);
          counted += data;
          expect_read(snap("STAT_COALESCED"), data, "counters copied in the same cycle");
        end
        pulsing = 1'b0;
      end
    join
    settle();
    write_snapshot(32'h3);
    apb_read(snap("STAT_COMMANDS"), data, error);
    counted += data;
    if (counted != total) begin
      fail($sformatf("snapshots with clear add up to %0d commands, %0d were counted", counted,
                     total));
    end
    expect_read(snap("STAT_COALESCED"), data, "counters copied in the same cycle");
    expect_read(12'(header_offset("STAT_COMMANDS")), 0, "COMMANDS after the last clear");

    // Wrap from 0xFFFF_FFFF to 0, by a single event and by a multi-slot add
    @(negedge clk);
    u_dut.u_regs.u_stats.count_q[0] = 32'hFFFF_FFFE;
    u_dut.u_regs.u_stats.count_q[9] = 32'hFFFF_FFF8;
    pulse_commands(3);
    @(negedge clk);
    alloc_csr_stat.programmed = 1'b1;
    alloc_csr_stat.slots = 5'd16;
    alloc_csr_stat.slots_stream = STREAM_GC;
    @(negedge clk);
    alloc_csr_stat = '0;
    settle();
    expect_read(12'(header_offset("STAT_COMMANDS")), 1, "COMMANDS wrapped");
    expect_read(12'(header_offset("STAT_SLOTS_GC")), 8, "SLOTS_GC wrapped");

    // A write to one counter clears only that counter
    pulse_commands(4);
    xlt_csr_stat.map_hit = 1'b1;
    @(negedge clk);
    xlt_csr_stat = '0;
    settle();
    apb_write(12'(header_offset("STAT_COMMANDS")), 32'hFFFF_FFFF, error);
    if (error) fail("pslverr on a counter clear");
    expect_read(12'(header_offset("STAT_COMMANDS")), 0, "COMMANDS cleared alone");
    expect_read(12'(header_offset("STAT_MAP_HITS")), 1, "MAP_HITS kept");
    ckpt_csr_fill = '0;
    fail_csr_stat = '0;
  endtask

  // INTERRUPTS
  localparam int IRQ_SOURCES = 14;

  // Bits that one raise of each source must set
  function automatic logic [31:0] source_bits(int source);
    case (source)
      8, 9: return 32'h180;
      10: return 32'h200;
      11: return 32'h400;
      12, 13: return 32'h800;
      default: return 32'h1 << source;
    endcase
  endfunction

  // One read or one write through the arbiter, answered with SLVERR or DECERR
  task automatic dram_error(bit write);
    longint taken = slave_errors_taken;
    slave_ar_pct = 100;
    slave_aw_pct = 100;
    slave_w_pct = 100;
    slave_r_pct = 100;
    slave_latency_min = 1;
    slave_latency_max = 10;
    slave_error_pct = 100;
    client_read_len_max = 0;
    client_burst_max[MM_CLIENT_GC] = 0;
    @(negedge clk);
    if (write) client_write_pct[MM_CLIENT_GC] = 100;
    else client_read_pct[MM_CLIENT_XLT] = 100;
    @(negedge clk);
    client_write_pct[MM_CLIENT_GC] = 0;
    client_read_pct[MM_CLIENT_XLT] = 0;
    drain_dram(write ? "write error" : "read error");
    slave_error_pct = 0;
    if (slave_errors_taken == taken) fail("no error response was taken from the port");
  endtask

  // Raises one interrupt source once. Source 7 is the end of a clean rebuild, 8 the end of one with
  // an inconsistent journal and 9 the end of one with a bad image slot. Sources 12 and 13 are a DRAM
  // read and a DRAM write with an error response.
  task automatic raise_irq(int source);
    if (source >= 7 && source <= 9) begin
      @(negedge clk);
      rebuild_csr_busy = 1'b1;
      repeat (3) @(negedge clk);
      rebuild_csr_result = '0;
      rebuild_csr_result.error = source == 8;
      rebuild_csr_result.image_error = source == 9;
      rebuild_csr_done = 1'b1;
      rebuild_csr_busy = 1'b0;
      @(negedge clk);
      return;
    end
    if (source >= 12) begin
      dram_error(source == 13);
      return;
    end
    @(negedge clk);
    case (source)
      0: blk_csr_irq.pool_empty = 1'b1;
      1: begin
        cmd_csr_irq.read_unc = 1'b1;
        cmd_csr_irq.read_unc_lpn = 31'h0BAD_0001;
      end
      2: mshr_csr_irq.map_unc = 1'b1;
      3: sched_csr_irq.program_fail = 1'b1;
      4: sched_csr_irq.erase_fail = 1'b1;
      5: fail_csr_irq = 1'b1;
      10: fail_csr_stat.retired = 1'b1;
      11: gc_csr_irq.map_unc = 1'b1;
      default: ckpt_csr_stat.full = 1'b1;
    endcase
    @(negedge clk);
    blk_csr_irq = '0;
    cmd_csr_irq = '0;
    mshr_csr_irq = '0;
    gc_csr_irq = '0;
    sched_csr_irq = '0;
    fail_csr_irq = 1'b0;
    fail_csr_stat = '0;
    ckpt_csr_stat = '0;
  endtask

  task automatic expect_irq(logic level, string what);
    repeat (2) @(negedge clk);
    if (irq !== level) fail($sformatf("%s: irq %b, expected %b", what, irq, level));
  endtask

  task automatic test_interrupts();
    logic error;
    logic [11:0] status_offset = 12'(header_offset("IRQ_STATUS"));
    logic [11:0] enable_offset = 12'(header_offset("IRQ_ENABLE"));
    string names[12] = '{
        "POOL_EMPTY",
        "READ_UNC",
        "MAP_UNC",
        "PROGRAM_FAIL",
        "ERASE_FAIL",
        "SPARES_OUT",
        "JOURNAL_FULL",
        "REBUILD_DONE",
        "REBUILD_ERROR",
        "RETIRED",
        "MAP_LOST",
        "DRAM_ERROR"
    };
    for (int bit_index = 0; bit_index < 12; bit_index++) begin
      if (mm_header_value({"IRQ_", names[bit_index]}) != (longint'(1) << bit_index)) begin
        fail($sformatf("header bit of IRQ_%s wrong", names[bit_index]));
      end
    end
    if (mm_header_value("IRQ_ALL") != 'hFFF) fail("header IRQ_ALL wrong");

    for (int source = 0; source < IRQ_SOURCES; source++) begin
      logic [31:0] bits = source_bits(source);
      string what = $sformatf("source %0d", source);
      apb_write(enable_offset, 32'h0, error);
      raise_irq(source);
      expect_read(status_offset, bits, {what, " raised while masked"});
      expect_irq(1'b0, {what, " masked"});
      apb_write(enable_offset, ~bits, error);
      expect_irq(1'b0, {what, " with the other bits enabled"});
      apb_write(enable_offset, bits, error);
      expect_irq(1'b1, {what, " enabled"});
      apb_write(status_offset, ~bits, error);
      expect_read(status_offset, bits, {what, " kept by a clear of the other bits"});
      expect_irq(1'b1, {what, " still pending"});
      apb_write(status_offset, bits, error);
      if (error) fail("pslverr on an IRQ_STATUS write");
      expect_read(status_offset, 0, {what, " cleared"});
      expect_irq(1'b0, {what, " after its clear"});
      rebuild_csr_done = 1'b0;
    end
    expect_read(12'(header_offset("UNC_LPN")), 32'h0BAD_0001, "UNC_LPN of the raised read");

    // A rebuild that starts, or stays idle, raises nothing
    apb_write(enable_offset, 32'hFFF, error);
    @(negedge clk);
    rebuild_csr_busy = 1'b1;
    repeat (4) @(negedge clk);
    expect_read(status_offset, 0, "rebuild still busy");
    rebuild_csr_result.error = 1'b1;
    repeat (4) @(negedge clk);
    expect_read(status_offset, 0, "result change while busy");

    // An event in the cycle of its own clear keeps the bit set
    fork
      apb_write(status_offset, 32'h20, error);
      begin
        @(negedge clk);
        @(negedge clk);
        fail_csr_irq = 1'b1;
        @(negedge clk);
        fail_csr_irq = 1'b0;
      end
    join
    expect_read(status_offset, 32'h20, "event in the cycle of its clear");
    apb_write(status_offset, 32'h20, error);
    expect_read(status_offset, 0, "cleared after the event");
    rebuild_csr_busy = 1'b0;
    rebuild_csr_result = '0;
    @(negedge clk);
    apb_write(status_offset, 32'hFFF, error);
    apb_write(enable_offset, 32'h0, error);
  endtask

  // DRAM TRAFFIC
  task automatic clear_dram_models();
    for (int client = 0; client < CLIENTS; client++) begin
      client_reads[client].delete();
      client_read_beat[client] = 0;
      client_w_queue[client].delete();
      client_w_beat[client] = 0;
      client_b_expect[client].delete();
      slave_outstanding[client] = 0;
      client_read_pct[client]   = 0;
      client_write_pct[client]  = 0;
    end
    slave_reads.delete();
    slave_read_index = -1;
    slave_read_beat  = 0;
    slave_aw.delete();
    slave_w_beat = 0;
    slave_b.delete();
    slave_w_beats.delete();
    slave_total = 0;
  endtask

  function automatic int reads_pending();
    int pending = slave_reads.size();
    for (int client = 0; client < CLIENTS; client++) begin
      foreach (client_reads[client][id]) pending += client_reads[client][id].size();
      foreach (client_b_expect[client][id]) pending += client_b_expect[client][id];
      pending += client_w_queue[client].size();
    end
    return pending;
  endfunction

  task automatic drain_dram(string phase);
    longint start = cycle;
    for (int client = 0; client < CLIENTS; client++) begin
      client_read_pct[client]  = 0;
      client_write_pct[client] = 0;
    end
    while (reads_pending() != 0 || ar_valid_any() || aw_valid_any()) begin
      @(negedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf(
             "%s: DRAM traffic did not drain: slave reads %0d aw %0d w beats %0d b %0d",
             phase,
             slave_reads.size(),
             slave_aw.size(),
             slave_w_beats.size(),
             slave_b.size()
             ));
        for (int client = 0; client < CLIENTS; client++) begin
          $display("client %0d: w queue %0d ar_valid %0d aw_valid %0d w_valid %0d", client,
                   client_w_queue[client].size(), ar_valid[client], aw_valid[client],
                   w_valid[client]);
          foreach (client_reads[client][id])
          if (client_reads[client][id].size() != 0)
            $display("  read id %0d pending %0d", id, client_reads[client][id].size());
          foreach (client_b_expect[client][id])
          if (client_b_expect[client][id] != 0)
            $display("  write id %0d pending %0d", id, client_b_expect[client][id]);
        end
        return;
      end
    end
    repeat (20) @(negedge clk);
    $display(
        "[%0d] %s drained: reads per client %0d %0d %0d %0d %0d %0d, max outstanding %0d %0d %0d %0d %0d %0d total %0d",
        cycle, phase, client_reads_done[0], client_reads_done[1], client_reads_done[2],
        client_reads_done[3], client_reads_done[4], client_reads_done[5], slave_outstanding_max[0],
        slave_outstanding_max[1], slave_outstanding_max[2], slave_outstanding_max[3],
        slave_outstanding_max[4], slave_outstanding_max[5], slave_total_max);
  endtask

  // A client without a read budget keeps its request up for good, so it is left out here
  function automatic bit ar_valid_any();
    for (int client = 0; client < CLIENTS; client++) begin
      if (ar_valid[client] && read_budget(client) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit aw_valid_any();
    for (int client = 0; client < CLIENTS; client++) if (aw_valid[client]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic set_traffic(int read_pct, int write_pct);
    for (int client = 0; client < CLIENTS; client++) begin
      client_read_pct[client]  = read_pct;
      client_write_pct[client] = write_pct;
      client_burst_max[client] = 7;
    end
  endtask

  task automatic test_saturate(longint cycles);
    $display("[%0d] every client saturating", cycle);
    // Single-beat reads with a long latency, so that the budgets bind before the data channel
    slave_ar_pct = 100;
    slave_r_pct = 100;
    slave_latency_min = 200;
    slave_latency_max = 300;
    client_read_len_max = 0;
    set_traffic(100, 0);
    // Client 6 reads only during a rebuild, when no other client reads, so its budget lies
    // outside the total and is checked on its own below
    client_read_pct[MM_CLIENT_CKPT] = 0;
    repeat (3000) @(negedge clk);
    for (int client = 0; client < CLIENTS; client++) begin
      if (client == MM_CLIENT_CKPT) continue;
      if (slave_outstanding_max[client] != read_budget(client)) begin
        fail($sformatf(
             "client %0d peaked at %0d reads, budget %0d",
             client,
             slave_outstanding_max[client],
             read_budget(
                 client
             )
             ));
      end
    end
    if (slave_total_max != MM_DRAM_READS) begin
      fail($sformatf("%0d reads outstanding at most, expected %0d", slave_total_max, MM_DRAM_READS
           ));
    end
    drain_dram("budgets");

    // Client 6 alone
    set_traffic(0, 0);
    client_read_pct[MM_CLIENT_CKPT] = 100;
    repeat (3000) @(negedge clk);
    if (slave_outstanding_max[MM_CLIENT_CKPT] != MM_READS_CKPT) begin
      fail($sformatf("client 6 alone peaked at %0d reads, budget %0d",
                     slave_outstanding_max[MM_CLIENT_CKPT], MM_READS_CKPT));
    end
    drain_dram("client 6 budget");

    // Bursts, random latency and stalls on every channel
    slave_ar_pct = 80;
    slave_aw_pct = 70;
    slave_w_pct = 70;
    slave_r_pct = 80;
    slave_latency_min = 1;
    slave_latency_max = 300;
    client_read_len_max = 3;
    set_traffic(100, 30);
    repeat (cycles) @(negedge clk);
    drain_dram("saturate");
    for (int client = 0; client < CLIENTS; client++) begin
      if ((read_budget(
              client
          ) != 0 && client_reads_done[client] == 0) || client_writes_done[client] == 0) begin
        fail($sformatf("client %0d starved", client));
      end
      if (read_budget(client) == 0 && (client_reads_done[client] != 0 || !ar_valid[client])) begin
        fail($sformatf("client %0d has no read budget, but its read went out", client));
      end
    end
  endtask

  task automatic test_gc_client();
    $display("[%0d] GC client reads up to its budget and writes, allocator read held", cycle);
    slave_ar_pct = 100;
    slave_r_pct = 100;
    slave_aw_pct = 80;
    slave_w_pct = 80;
    slave_latency_min = 100;
    slave_latency_max = 200;
    client_read_len_max = 3;
    client_read_pct[MM_CLIENT_GC] = 100;
    client_write_pct[MM_CLIENT_GC] = 50;
    client_burst_max[MM_CLIENT_GC] = 15;
    client_read_pct[MM_CLIENT_ALLOC] = 100;
    repeat (4000) @(negedge clk);
    if (slave_outstanding_max[MM_CLIENT_GC] != MM_READS_GC) begin
      fail($sformatf(
           "GC client peaked at %0d reads, budget %0d",
           slave_outstanding_max[MM_CLIENT_GC],
           MM_READS_GC
           ));
    end
    if (MM_READS_ALLOC != 0) fail("allocator read budget is not zero");
    if (!ar_valid[MM_CLIENT_ALLOC] || slave_outstanding_max[MM_CLIENT_ALLOC] != 0 ||
        client_reads_done[MM_CLIENT_ALLOC] != 0) begin
      fail("allocator read granted without a budget");
    end
    drain_dram("GC client");
    $display("[%0d] GC client: %0d reads, %0d writes", cycle, client_reads_done[MM_CLIENT_GC],
             client_writes_done[MM_CLIENT_GC]);
    if (client_reads_done[MM_CLIENT_GC] < 50 || client_writes_done[MM_CLIENT_GC] < 20) begin
      fail("GC client traffic did not complete");
    end
  endtask

  task automatic test_xlt_rate();
    real rate;
    $display("[%0d] xlt alone issues a read every cycle", cycle);
    slave_ar_pct = 100;
    slave_latency_max = 40;
    slave_ar_count = 0;
    slave_r_pct = 100;
    client_read_len_max = 0;
    client_read_pct[MM_CLIENT_XLT] = 100;
    repeat (2000) @(negedge clk);
    client_read_pct[MM_CLIENT_XLT] = 0;
    rate = real'(slave_ar_count) / real'(slave_ar_last - slave_ar_first + 1);
    $display("[%0d] xlt read rate %.3f per cycle", cycle, rate);
    if (rate < 0.9) fail($sformatf("xlt read rate %.3f below 0.9", rate));
    drain_dram("xlt rate");
  endtask

  task automatic test_bursts();
    $display("[%0d] single-beat writes against 16-beat bursts", cycle);
    slave_aw_pct = 100;
    slave_w_pct = 100;
    slave_latency_max = 20;
    single_write_wait_max = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      client_burst_max[client] = 15;
      client_write_pct[client] = (client == MM_CLIENT_XLT) ? 30 : 100;
    end
    client_burst_max[MM_CLIENT_XLT] = 0;
    // The journal writer issues single beats only
    client_burst_max[MM_CLIENT_CKPT] = 0;
    repeat (5000) @(negedge clk);
    drain_dram("bursts");
    $display("[%0d] single-beat write waited at most %0d cycles for its address", cycle,
             single_write_wait_max);
    if (client_writes_done[MM_CLIENT_XLT] < 50) fail("single-beat writes starved");
    if (single_write_wait_max > 100) begin
      fail($sformatf("single-beat write waited %0d cycles", single_write_wait_max));
    end
  endtask

  // An access phase that is under way when reset falls waits through the reset and the first cycle
  // after it, then completes once. A read returns the register, and a write of REBUILD.start pulses
  // the start once.
  task automatic held_access_across_reset(bit write);
    int pulses_before = rebuild_pulses;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = 12'(mm_header_value(write ? "REBUILD" : "ID"));
    s_apb_pwdata = 32'h1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    rst_n = 1'b0;
    clear_dram_models();
    #1;
    if (s_apb_pready) fail("pready high in reset");
    repeat (2) @(negedge clk);
    if (s_apb_pready) fail("pready high in reset");
    rst_n = 1'b1;
    set_traffic(60, 60);
    for (int client = 0; client < CLIENTS; client++) client_burst_max[client] = 15;
    #1;
    if (s_apb_pready || m_axi_rready || m_axi_bready) begin
      fail("a ready is high in the first cycle after reset");
    end
    @(negedge clk);
    if (!s_apb_pready) fail("pready low in the second cycle after reset");
    if (!write && (s_apb_prdata != 32'(mm_header_value("ID_VALUE")) || s_apb_pslverr)) begin
      fail($sformatf("ID read held across reset returned %08h, pslverr %0d", s_apb_prdata,
                     s_apb_pslverr));
    end
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    repeat (3) @(negedge clk);
    if (write && rebuild_pulses != pulses_before + 1) begin
      fail($sformatf("REBUILD write held across reset pulsed the start %0d times",
                     rebuild_pulses - pulses_before));
    end
    if (!write && rebuild_pulses != pulses_before) fail("ID read pulsed the rebuild start");
  endtask

  task automatic test_reset_in_burst();
    $display("[%0d] reset in mid-burst", cycle);
    slave_ar_pct = 60;
    slave_aw_pct = 60;
    slave_w_pct = 40;
    slave_latency_max = 50;
    set_traffic(60, 60);
    for (int client = 0; client < CLIENTS; client++) client_burst_max[client] = 15;
    for (int round = 0; round < 3; round++) begin
      logic error;
      apb_write(12'(mm_header_value("COLD_PAGES")), 32'd5, error);
      blk_csr_irq.pool_empty = 1'b1;
      @(negedge clk);
      blk_csr_irq.pool_empty = 1'b0;
      repeat ($urandom_range(900, 300)) @(negedge clk);
      if (!m_axi_wvalid && !m_axi_rvalid) @(negedge clk);
      rst_n = 1'b0;
      clear_dram_models();
      repeat (2) @(negedge clk);
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready) begin
        fail("AXI outputs active in reset");
      end
      // A register read starts in the first cycle after reset.
      rst_n = 1'b1;
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      s_apb_paddr = 12'(mm_header_value("ID"));
      set_traffic(60, 60);
      for (int client = 0; client < CLIENTS; client++) client_burst_max[client] = 15;
      @(negedge clk);
      s_apb_penable = 1'b1;
      @(posedge clk);
      if (s_apb_prdata != 32'(mm_header_value("ID_VALUE")) || s_apb_pslverr) begin
        fail("ID read in the first cycle after reset failed");
      end
      @(negedge clk);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      expect_read(12'(mm_header_value("IRQ_STATUS")), 0, "irq status after reset");
      expect_read(12'(mm_header_value("COLD_PAGES")), 32, "cold pages after reset");
    end

    // Accesses held across a reset in mid-traffic, the write with every sweep done
    init_done = '1;
    for (int round = 0; round < 4; round++) begin
      repeat ($urandom_range(900, 300)) @(negedge clk);
      held_access_across_reset(round % 2 == 1);
    end
    repeat (1000) @(negedge clk);
    drain_dram("reset in burst");
  endtask

  // MAIN
  initial begin
    string test_name;
    int seed;
    longint cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    gtd_csr_format_done = 1'b0;
    blk_csr_format_done = 1'b0;
    cmd_csr_stat = '0;
    xlt_csr_stat = '0;
    mshr_csr_stat = '0;
    alloc_csr_stat = '0;
    sched_csr_stat = '0;
    gc_csr_stat = '0;
    ckpt_csr_stat = '0;
    ckpt_csr_fill = '0;
    cmd_csr_irq = '0;
    mshr_csr_irq = '0;
    gc_csr_irq = '0;
    blk_csr_irq = '0;
    sched_csr_irq = '0;
    fail_csr_stat = '0;
    fail_csr_irq = 1'b0;
    rebuild_csr_busy = 1'b0;
    rebuild_csr_done = 1'b0;
    rebuild_csr_result = '0;
    init_done = '0;
    blk_csr_free_count = '0;
    gc_csr_idle = 1'b1;
    ckpt_csr_settled = 1'b1;
    alloc_csr_settled = 1'b1;
    format_pulses_gtd = 0;
    format_pulses_blk = 0;
    rebuild_pulses = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      client_read_next[client] = 0;
      client_reads_done[client] = 0;
      client_write_seq[client] = 0;
      client_writes_done[client] = 0;
      slave_outstanding_max[client] = 0;
      client_burst_max[client] = 7;
    end
    slave_total_max = 0;
    slave_ar_count = 0;
    client_read_len_max = 3;
    slave_r_pct = 80;
    slave_latency_min = 1;
    slave_error_pct = 0;
    slave_errors_taken = 0;
    clear_dram_models();

    fork
      begin
        wait (cycle >= 1000000);
        fail("watchdog expired");
        $display("TEST FAILED");
        $finish;
      end
    join_none

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "regs": test_registers();
      "saturate": test_saturate(cycles);
      "rate": test_xlt_rate();
      "bursts": test_bursts();
      "reset": test_reset_in_burst();
      "gc_client": test_gc_client();
      "stats": test_stats();
      "irq": test_interrupts();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
