// AXI, budget and register checks for mm_csr.
module mm_csr_chk
  import mm_pkg::*;
#(
    parameter int unsigned CLIENTS = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_awid,
    input logic [MM_DRAM_ADDR_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [MM_DRAM_DATA_W-1:0] m_axi_wdata,
    input logic                      m_axi_wlast,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_bid,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_arid,
    input logic [MM_DRAM_ADDR_W-1:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_rid,
    input logic                      m_axi_rlast,

    input logic [CLIENTS-1:0] ar_valid,
    input logic [CLIENTS-1:0] ar_ready,
    input logic [CLIENTS-1:0] aw_valid,
    input logic [CLIENTS-1:0] aw_ready,
    input logic [CLIENTS-1:0] w_valid,
    input logic [CLIENTS-1:0] w_ready,
    input logic [CLIENTS-1:0] r_valid,
    input logic [CLIENTS-1:0] b_valid,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic csr_all_ready,
    input logic [7:0] init_done,
    input logic format_busy_q,
    input logic [7:0] design_reads[CLIENTS]  // the arbiter's own per-client read counts
);

  int reads_q[CLIENTS];
  int reads_total_q;
  int address_lengths_q[$];
  int data_lengths_q[$];
  int w_beat_q;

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

  // AXI HANDSHAKES
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));

  responses_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) |-> m_axi_rready && m_axi_bready);

  known_client_on_r :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> 32'(m_axi_rid >> MM_DRAM_LID_W) < CLIENTS);

  known_client_on_b :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> 32'(m_axi_bid >> MM_DRAM_LID_W) < CLIENTS);

  // CLIENT HANDSHAKES
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    ar_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) ar_ready[client] |-> ar_valid[client]);

    aw_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) aw_ready[client] |-> aw_valid[client]);

    client_ar_held :
    assert property (@(posedge clk) disable iff (!rst_n) ar_valid[client] && !ar_ready[client] |=> ar_valid[client]);

    client_aw_held :
    assert property (@(posedge clk) disable iff (!rst_n) aw_valid[client] && !aw_ready[client] |=> aw_valid[client]);

    budget_kept :
    assert property (@(posedge clk) disable iff (!rst_n) reads_q[client] >= 0 && reads_q[client] <= read_budget(
        client
    ));
  end

  // The arbiter counts a read when it is granted, and the AXI port sees it up to two cycles later
  // through the output register, so the two counts may differ by that much and never more.
  for (genvar client = 0; client < CLIENTS; client++) begin : g_count
    arbiter_count_tracks_port :
    assert property (@(posedge clk) disable iff (!rst_n) int'(design_reads[client]) >= reads_q[client] &&
                     int'(design_reads[client]) <= reads_q[client] + 2);
  end

  one_grant_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ar_ready
  ) && $onehot0(
      aw_ready
  ) && $onehot0(
      w_ready
  ));

  // A client with no read budget is never granted a read
  for (genvar client = 0; client < CLIENTS; client++) begin : g_no_budget
    if (read_budget(client) == 0) begin : g_zero
      zero_budget_never_granted :
      assert property (@(posedge clk) disable iff (!rst_n) !ar_ready[client]);
    end
  end

  one_return_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(r_valid) && $onehot0(b_valid));

  // READ BUDGETS AT THE AXI PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) reads_q[client] <= 0;
      reads_total_q <= 0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        reads_q[client] <= reads_q[client] +
            int'(m_axi_arvalid && m_axi_arready && 32'(m_axi_arid >> MM_DRAM_LID_W) == client) -
            int'(m_axi_rvalid && m_axi_rready && m_axi_rlast &&
                 32'(m_axi_rid >> MM_DRAM_LID_W) == client);
      end
      reads_total_q <= reads_total_q + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  total_reads_kept :
  assert property (@(posedge clk) disable iff (!rst_n) reads_total_q >= 0 && reads_total_q <= int'(MM_DRAM_READS));

  // WRITE BURSTS
  // Write data may lead its address on the port, so the burst lengths seen on AW and on W are
  // queued separately and compared in order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_lengths_q.delete();
      data_lengths_q.delete();
      w_beat_q <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) address_lengths_q.push_back(int'(m_axi_awlen));
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          data_lengths_q.push_back(w_beat_q);
          w_beat_q <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
      if (address_lengths_q.size() != 0 && data_lengths_q.size() != 0) begin
        burst_length_matches : assert (address_lengths_q[0] == data_lengths_q[0]);
        void'(address_lengths_q.pop_front());
        void'(data_lengths_q.pop_front());
      end
    end
  end

  // REGISTERS
  // An access phase held across a reset waits in the first cycle after it
  apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && $past(
      rst_n
  ) |-> s_apb_pready);

  apb_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !s_apb_pready);

  dram_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> !m_axi_rready && !m_axi_bready && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  ready_needs_sweeps :
  assert property (@(posedge clk) disable iff (!rst_n) csr_all_ready |-> $past(
      &init_done
  ) && !$past(
      format_busy_q
  ));

endmodule
