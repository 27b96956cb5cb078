// AXI4 arbiter that shares the DRAM port between the DRAM clients.
module mm_csr_dram
  import mm_pkg::*;
#(
    parameter int unsigned CLIENTS = 6,
    localparam int unsigned CLIENT_INDEX_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic    [CLIENTS-1:0] ar_valid,
    output logic    [CLIENTS-1:0] ar_ready,
    input  dram_a_t [CLIENTS-1:0] ar,
    output logic    [CLIENTS-1:0] r_valid,
    output dram_r_t               r,
    input  logic    [CLIENTS-1:0] aw_valid,
    output logic    [CLIENTS-1:0] aw_ready,
    input  dram_a_t [CLIENTS-1:0] aw,
    input  logic    [CLIENTS-1:0] w_valid,
    output logic    [CLIENTS-1:0] w_ready,
    input  dram_w_t [CLIENTS-1:0] w,
    output logic    [CLIENTS-1:0] b_valid,
    output dram_b_t               b,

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

    output logic response_error  // SLVERR or DECERR on R or B
);

  localparam int unsigned READS_W = $clog2(MM_DRAM_READS + 1);
  localparam logic [2:0] BEAT_SIZE = 3'd5;  // 32-byte beats
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned ORDER_DEPTH = 8;

  typedef struct packed {
    logic [MM_DRAM_ID_W-1:0] id;
    logic [MM_DRAM_ADDR_W-1:0] addr;
    logic [7:0] len;
  } axi_a_t;

  // Only the ready output of the order queue is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic order_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [READS_W-1:0] read_budget(int unsigned client);
    case (client)
      MM_CLIENT_XLT: return READS_W'(MM_READS_XLT);
      MM_CLIENT_MSHR: return READS_W'(MM_READS_MSHR);
      MM_CLIENT_GTD: return READS_W'(MM_READS_GTD);
      MM_CLIENT_BLK: return READS_W'(MM_READS_BLK);
      MM_CLIENT_ALLOC: return READS_W'(MM_READS_ALLOC);
      MM_CLIENT_GC: return READS_W'(MM_READS_GC);
      MM_CLIENT_CKPT: return READS_W'(MM_READS_CKPT);
      default: return '0;
    endcase
  endfunction

  logic running_q;

  logic [READS_W-1:0] reads_q[CLIENTS];
  logic [READS_W-1:0] reads_total_q;
  logic [CLIENTS-1:0] ar_eligible;
  logic ar_grant_valid;
  logic [CLIENTS-1:0] ar_grant;
  logic [CLIENT_INDEX_W-1:0] ar_grant_index;
  logic ar_room;
  logic ar_push;
  axi_a_t ar_entry;
  axi_a_t ar_out;
  logic read_return;
  logic [MM_DRAM_CLIENT_W-1:0] read_return_client;

  logic aw_grant_valid;
  logic [CLIENTS-1:0] aw_grant;
  logic [CLIENT_INDEX_W-1:0] aw_grant_index;
  logic aw_room;
  logic aw_push;
  axi_a_t aw_entry;
  axi_a_t aw_out;
  logic order_in_ready;
  logic order_valid;
  logic order_pop;
  logic [CLIENT_INDEX_W-1:0] order_client;
  logic w_room;
  logic w_push;
  dram_w_t w_entry;
  dram_w_t w_out;

  // Every ready, including R and B, waits for a flop set after reset, so that no transfer is
  // taken while the arbiter is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign m_axi_rready = running_q;
  assign m_axi_bready = running_q;

  // READ BUDGETS
  assign read_return = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign read_return_client = m_axi_rid[MM_DRAM_ID_W-1-:MM_DRAM_CLIENT_W];

  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      ar_eligible[client] = ar_valid[client] && (reads_q[client] < read_budget(client)) &&
          (reads_total_q < READS_W'(MM_DRAM_READS));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        reads_q[client] <= '0;
      end
      reads_total_q <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (ar_ready[client] !=
            (read_return && read_return_client == MM_DRAM_CLIENT_W'(client))) begin
          reads_q[client] <= ar_ready[client] ? reads_q[client] + READS_W'(1) :
              reads_q[client] - READS_W'(1);
        end
      end
      if (ar_push != read_return) begin
        reads_total_q <= ar_push ? reads_total_q + READS_W'(1) : reads_total_q - READS_W'(1);
      end
    end
  end

  // READ ADDRESS
  mm_rr_arb #(
      .REQUESTERS(CLIENTS)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_eligible),
      .accept     (ar_room && running_q),
      .grant_valid(ar_grant_valid),
      .grant      (ar_grant),
      .grant_index(ar_grant_index)
  );

  assign ar_push = ar_grant_valid && ar_room && running_q;
  assign ar_ready = ar_push ? ar_grant : '0;
  assign ar_entry = '{
          id: {MM_DRAM_CLIENT_W'(ar_grant_index), ar[ar_grant_index].id},
          addr: ar[ar_grant_index].addr,
          len: ar[ar_grant_index].len
      };

  mm_skid #(
      .WIDTH($bits(axi_a_t))
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (ar_room),
      .in_data  (ar_entry),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen = ar_out.len;
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;

  // READ DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        r_valid[client] <= m_axi_rvalid && m_axi_rready &&
            read_return_client == MM_DRAM_CLIENT_W'(client);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r <= '{
          id: m_axi_rid[MM_DRAM_LID_W-1:0],
          data: m_axi_rdata,
          resp: m_axi_rresp,
          last: m_axi_rlast
      };
    end
  end

  // WRITE ADDRESS
  // Write data follows the order in which addresses were granted, one whole burst at a time.
  mm_rr_arb #(
      .REQUESTERS(CLIENTS)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_valid),
      .accept     (aw_room && order_in_ready && running_q),
      .grant_valid(aw_grant_valid),
      .grant      (aw_grant),
      .grant_index(aw_grant_index)
  );

  assign aw_push = aw_grant_valid && aw_room && order_in_ready && running_q;
  assign aw_ready = aw_push ? aw_grant : '0;
  assign aw_entry = '{
          id: {MM_DRAM_CLIENT_W'(aw_grant_index), aw[aw_grant_index].id},
          addr: aw[aw_grant_index].addr,
          len: aw[aw_grant_index].len
      };

  mm_skid #(
      .WIDTH($bits(axi_a_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_room),
      .in_data  (aw_entry),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;

  mm_fifo #(
      .WIDTH(CLIENT_INDEX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aw_push),
      .in_ready   (order_in_ready),
      .in_data    (aw_grant_index),
      .out_valid  (order_valid),
      .out_ready  (order_pop),
      .out_data   (order_client),
      .count      (order_count),
      .almost_full(order_almost_full)
  );

  // WRITE DATA
  assign w_push = order_valid && w_room && w_valid[order_client];
  assign w_entry = w[order_client];
  assign order_pop = w_push && w_entry.last;

  always_comb begin
    w_ready = '0;
    w_ready[order_client] = order_valid && w_room;
  end

  mm_skid #(
      .WIDTH($bits(dram_w_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_room),
      .in_data  (w_entry),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // WRITE RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        b_valid[client] <= m_axi_bvalid && m_axi_bready &&
            m_axi_bid[MM_DRAM_ID_W-1-:MM_DRAM_CLIENT_W] == MM_DRAM_CLIENT_W'(client);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b <= '{id: m_axi_bid[MM_DRAM_LID_W-1:0], resp: m_axi_bresp};
    end
  end

  // ERROR RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error <= 1'b0;
    end else begin
      response_error <= (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) ||
          (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);
    end
  end

endmodule
