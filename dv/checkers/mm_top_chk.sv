// Protocol checks on the ports of mm_top.
module mm_top_chk
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned PLANES   = MM_PLANES
) (
    input logic clk,
    input logic rst_n,

    input logic         s_cmd_tvalid,
    input logic         s_cmd_tready,
    input logic [127:0] s_cmd_tdata,
    input logic         m_cpl_tvalid,
    input logic         m_cpl_tready,
    input logic [127:0] m_cpl_tdata,

    input logic                    m_fw_tvalid,
    input logic                    m_fw_tready,
    input logic [           127:0] m_fw_tdata,
    input logic                    m_fw_tlast,
    input logic [MM_CHANNEL_W-1:0] m_fw_tdest,
    input logic                    s_fs_tvalid,
    input logic                    s_fs_tready,
    input logic [           127:0] s_fs_tdata,

    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_awid,
    input logic [MM_DRAM_ADDR_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [MM_DRAM_DATA_W-1:0] m_axi_wdata,
    input logic [MM_DRAM_STRB_W-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_arid,
    input logic [MM_DRAM_ADDR_W-1:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic [  MM_DRAM_ID_W-1:0] m_axi_rid,
    input logic                      m_axi_rlast,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic irq,

    // Internal nets around the rebuild
    input logic rebuild_busy,
    input logic rebuild_ckpt_lent,
    input logic enable,
    input logic gc_sched_read_valid,
    input logic gc_xlt_req_valid,
    input logic gc_dram_aw_valid,
    input logic gc_dram_w_valid,
    input logic ckpt_dram_aw_valid,
    input logic ckpt_dram_w_valid,
    input logic rebuild_blk_load,
    input logic blk_rebuild_load_done,
    input logic gc_gtd_lost_valid,
    input logic gtd_mshr_lost_done_valid,
    input logic lost_cas_ok,
    input logic wb_valid,
    input mpn_t wb_mpn,
    input logic map_take_stuck,  // a map-stream take finds no reserve and an empty pool
    input logic ckpt_recover,  // from a rebuilt head to the first root after it
    input logic ckpt_room_wait  // a record other than a trim or mark waits for journal room
);

  localparam int unsigned PROGRAM_BEATS = PLANES * 4;
  localparam int unsigned TAGS = MM_COMMANDS;

  int unsigned errors;  // read by the testbench

  // HANDSHAKES HOLD
  property held(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_cmd_held :
  assert property (held(s_cmd_tvalid, s_cmd_tready, 256'(s_cmd_tdata)))
  else begin
    errors++;
    $error("command port: valid dropped or payload changed before ready");
  end

  a_cpl_held :
  assert property (held(m_cpl_tvalid, m_cpl_tready, 256'(m_cpl_tdata)))
  else begin
    errors++;
    $error("completion port: valid dropped or payload changed before ready");
  end

  a_fw_held :
  assert property (held(m_fw_tvalid, m_fw_tready, {m_fw_tdest, m_fw_tlast, m_fw_tdata}))
  else begin
    errors++;
    $error("flash work port: valid dropped or payload changed before ready");
  end

  a_fs_held :
  assert property (held(s_fs_tvalid, s_fs_tready, 256'(s_fs_tdata)))
  else begin
    errors++;
    $error("flash status port: valid dropped or payload changed before ready");
  end

  a_ar_held :
  assert property (held(
      m_axi_arvalid,
      m_axi_arready,
      {
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
      }
  ))
  else begin
    errors++;
    $error("AXI AR: valid dropped or payload changed before ready");
  end

  a_aw_held :
  assert property (held(
      m_axi_awvalid,
      m_axi_awready,
      {
        m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
      }
  ))
  else begin
    errors++;
    $error("AXI AW: valid dropped or payload changed before ready");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else begin
    errors++;
    $error("AXI W: valid dropped or payload changed before ready");
  end

  // ALWAYS-READY CHANNELS
  a_fs_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_tready |=> s_fs_tready)
  else begin
    errors++;
    $error("flash status port: ready dropped after it rose");
  end

  a_dram_responses_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_axi_rready && m_axi_bready)
  else begin
    errors++;
    $error("AXI: rready or bready low out of reset");
  end

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && $past(
      rst_n
  ) |-> s_apb_pready)
  else begin
    errors++;
    $error("APB: access phase without pready");
  end

  // CLOSED IN RESET
  // No port may take a transfer while rst_n is low or at the first edge after it rises. The block
  // then drives no valid and no ready, and irq is low.
  logic port_open;
  assign port_open = m_cpl_tvalid || m_fw_tvalid || m_axi_awvalid || m_axi_wvalid ||
      m_axi_arvalid || s_cmd_tready || s_fs_tready || m_axi_rready || m_axi_bready ||
      s_apb_pready || irq;

  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !port_open)
  else begin
    errors++;
    $error(
        "output high during reset: cpl %0d fw %0d aw %0d w %0d ar %0d cmd_ready %0d fs_ready %0d rready %0d bready %0d pready %0d irq %0d",
        m_cpl_tvalid, m_fw_tvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, s_cmd_tready,
        s_fs_tready, m_axi_rready, m_axi_bready, s_apb_pready, irq);
  end

  a_closed_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !port_open)
  else begin
    errors++;
    $error(
        "output high in the first cycle after reset: cpl %0d fw %0d aw %0d w %0d ar %0d cmd_ready %0d fs_ready %0d rready %0d bready %0d pready %0d irq %0d",
        m_cpl_tvalid, m_fw_tvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, s_cmd_tready,
        s_fs_tready, m_axi_rready, m_axi_bready, s_apb_pready, irq);
  end

  // The command port also stays closed until software has set enable. Ready follows enable through
  // one flop.
  a_cmd_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_tready |-> $past(enable))
  else begin
    errors++;
    $error("command port: ready with CTRL.enable clear");
  end

  // FLASH WORK FRAMING
  fw_hdr_t fw_header;
  int unsigned fw_beats_left;
  logic [MM_CHANNEL_W-1:0] fw_dest;
  assign fw_header = m_fw_tdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_beats_left <= 0;
    end else if (m_fw_tvalid && m_fw_tready) begin
      if (fw_beats_left == 0) begin
        if (int'(m_fw_tdest) != int'(fw_header.die) % CHANNELS) begin
          errors++;
          $error("flash work: die %0d on tdest %0d", fw_header.die, m_fw_tdest);
        end
        if (fw_header.op == FW_PROGRAM) begin
          if (m_fw_tlast) begin
            errors++;
            $error("flash work: tlast on a program header");
          end
          fw_beats_left <= PROGRAM_BEATS;
          fw_dest <= m_fw_tdest;
        end else if (!m_fw_tlast || fw_header.op > FW_ERASE) begin
          errors++;
          $error("flash work: one-beat descriptor of op %0d without tlast", fw_header.op);
        end
      end else begin
        if (m_fw_tlast != (fw_beats_left == 1) || m_fw_tdest != fw_dest) begin
          errors++;
          $error("flash work: tlast or tdest wrong on program beat %0d",
                 PROGRAM_BEATS + 1 - fw_beats_left);
        end
        fw_beats_left <= fw_beats_left - 1;
      end
    end
  end

  // AXI BURSTS
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned w_beats;
  int unsigned reads_total;
  int unsigned reads_of_client[MM_DRAM_CLIENTS];
  int unsigned read_budget[MM_DRAM_CLIENTS];
  logic [MM_DRAM_CLIENT_W-1:0] ar_client;
  logic [MM_DRAM_CLIENT_W-1:0] r_client;
  assign ar_client = m_axi_arid[MM_DRAM_ID_W-1-:MM_DRAM_CLIENT_W];
  assign r_client  = m_axi_rid[MM_DRAM_ID_W-1-:MM_DRAM_CLIENT_W];

  initial begin
    read_budget = '{
        MM_READS_XLT,
        MM_READS_MSHR,
        MM_READS_GTD,
        MM_READS_BLK,
        MM_READS_ALLOC,
        MM_READS_GC,
        MM_READS_CKPT
    };
  end

  always @(posedge clk or negedge rst_n) begin
    int unsigned aw_length;
    int unsigned w_length;
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats = 0;
      reads_total = 0;
      foreach (reads_of_client[i]) reads_of_client[i] = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01) begin
          errors++;
          $error("AXI AR: size %0d burst %0d", m_axi_arsize, m_axi_arburst);
        end
        reads_total++;
        reads_of_client[ar_client]++;
        if (reads_total > MM_DRAM_READS || reads_of_client[ar_client] > read_budget[ar_client]) begin
          errors++;
          $error("AXI AR: %0d reads outstanding, %0d of client %0d", reads_total,
                 reads_of_client[ar_client], ar_client);
        end
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        reads_total--;
        reads_of_client[r_client]--;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01) begin
          errors++;
          $error("AXI AW: size %0d burst %0d", m_axi_awsize, m_axi_awburst);
        end
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        aw_length = aw_lengths.pop_front();
        w_length  = w_lengths.pop_front();
        if (aw_length != w_length) begin
          errors++;
          $error("AXI W: wlast after %0d beats of a %0d-beat burst", w_length, aw_length);
        end
      end
      if (aw_lengths.size() > 0 && w_beats > aw_lengths[0]) begin
        errors++;
        $error("AXI W: %0d beats without wlast in a %0d-beat burst", w_beats, aw_lengths[0]);
        w_beats = 0;
      end
    end
  end

  // COMMANDS AND COMPLETIONS
  cmd_desc_t   command;
  cpl_desc_t   completion;
  int unsigned tag_count  [TAGS];
  assign command = s_cmd_tdata;
  assign completion = m_cpl_tdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (tag_count[i]) tag_count[i] = 0;
    end else begin
      if (m_cpl_tvalid && m_cpl_tready) begin
        if (completion.kind == CPL_CMD_DONE) begin
          if (tag_count[completion.tag] == 0) begin
            errors++;
            $error("completion: command done for tag %0d, which is not in flight", completion.tag);
          end else begin
            tag_count[completion.tag]--;
          end
        end else if (completion.kind != CPL_WB_RELEASE && tag_count[completion.tag] == 0) begin
          errors++;
          $error("completion: page descriptor for tag %0d, which is not in flight", completion.tag);
        end
      end
      if (s_cmd_tvalid && s_cmd_tready) tag_count[command.tag]++;
    end
  end

  // LENT PATHS
  // The rebuild borrows the GC read and lookup paths, the reads of DRAM client 6, and the writes
  // of client 6 up to its hand-over and of the GC client after it, so their owners must be silent
  // while it holds them.
  a_rebuild_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_busy |-> !enable)
  else begin
    errors++;
    $error("rebuild: CTRL.enable set while the rebuild runs");
  end

  a_rebuild_gc_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_busy |-> !gc_sched_read_valid && !gc_xlt_req_valid && !gc_dram_aw_valid &&
      !gc_dram_w_valid)
  else begin
    errors++;
    $error("rebuild: mm_gc asks for a read, a lookup or a write while the rebuild holds its paths");
  end

  a_rebuild_gc_no_lost :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_busy |-> !gc_gtd_lost_valid)
  else begin
    errors++;
    $error("rebuild: mm_gc asks for a lost-page swap while mm_mshr holds the port");
  end

  // Nothing else changes the directory while write-backs are held, so the swap of a page that
  // read uncorrectable always finds the copy it was loaded from
  a_rebuild_lost_swap_won :
  assert property (@(posedge clk) disable iff (!rst_n) gtd_mshr_lost_done_valid |-> lost_cas_ok)
  else begin
    errors++;
    $error("rebuild: the lost-page swap of a map fill found another directory entry");
  end

  a_rebuild_ckpt_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_ckpt_lent |-> !ckpt_dram_aw_valid && !ckpt_dram_w_valid)
  else begin
    errors++;
    $error("rebuild: mm_ckpt writes while the rebuild holds DRAM client 6");
  end

  a_rebuild_port_closed :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_busy |-> !s_cmd_tready)
  else begin
    errors++;
    $error("rebuild: the command port is ready while the rebuild runs");
  end

  // LOAD OF MM_BLK
  // Every load request is answered by exactly one done, after the request and before the next one
  logic blk_load_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_load_pending_q <= 1'b0;
    end else if (rebuild_blk_load) begin
      blk_load_pending_q <= 1'b1;
    end else if (blk_rebuild_load_done) begin
      blk_load_pending_q <= 1'b0;
    end
  end

  a_blk_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_blk_load |-> !blk_load_pending_q)
  else begin
    errors++;
    $error("rebuild: mm_blk asked to load again before its last load was done");
  end

  a_blk_load_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_rebuild_load_done |-> blk_load_pending_q && !rebuild_blk_load)
  else begin
    errors++;
    $error("rebuild: mm_blk reported a load done that was not asked for");
  end

  // WRITE-BACKS OF THE SWAPS
  // The swaps run in passes of one map page for each set in use, so a map page is written back at
  // most once for the token swaps and once for the trims. This bounds the map superblocks and the
  // journal records that a rebuild needs.
  int unsigned rebuild_writebacks[mpn_t];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !rebuild_busy) begin
      rebuild_writebacks.delete();
    end else if (wb_valid) begin
      if (!rebuild_writebacks.exists(wb_mpn)) rebuild_writebacks[wb_mpn] = 0;
      if (rebuild_writebacks[wb_mpn] >= 2) begin
        errors++;
        $error("rebuild: map page %0d written back %0d times", wb_mpn,
               rebuild_writebacks[wb_mpn] + 1);
      end
      rebuild_writebacks[wb_mpn]++;
    end
  end

  // No erase refills the pool before CTRL.enable, so a map-stream take of the swaps that finds
  // the reserve and the pool empty waits for good. A refill of the reserve from the last free
  // superblock shows the same flags for a few cycles, so only a wait of 64 cycles counts.
  int unsigned map_take_stuck_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_take_stuck_cycles <= 0;
    end else begin
      map_take_stuck_cycles <= rebuild_busy && map_take_stuck ? map_take_stuck_cycles + 1 : 0;
    end
  end

  a_rebuild_map_take :
  assert property (@(posedge clk) disable iff (!rst_n) map_take_stuck_cycles < 64)
  else begin
    errors++;
    $error("rebuild: a map-stream take finds the map reserve and the free pool empty");
  end

  // From the hand-over to the first root after it, the rebuild room holds the records of the
  // rebuild and of that checkpoint, which owes no write-back, so only a trim or mark may wait.
  a_recover_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_recover |-> !ckpt_room_wait)
  else begin
    errors++;
    $error("journal: a record waits for room before the first root after a rebuild");
  end

  // Commands still waiting for their command done, for the end-of-test check
  function automatic int unsigned open_commands();
    int unsigned total;
    total = 0;
    foreach (tag_count[i]) total += tag_count[i];
    return total;
  endfunction

endmodule
