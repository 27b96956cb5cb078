// Port, credit and bookkeeping checks for mm_cmd.
module mm_cmd_chk
  import mm_pkg::*;
#(
    parameter int unsigned REFUSED_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,

    input logic         s_cmd_tvalid,
    input logic         s_cmd_tready,
    input logic [127:0] s_cmd_tdata,
    input logic         m_cpl_tvalid,
    input logic         m_cpl_tready,
    input logic [127:0] m_cpl_tdata,

    input logic     cmd_xlt_req_valid,
    input logic     cmd_xlt_req_ready,
    input xlt_req_t cmd_xlt_req,
    input logic     xlt_cmd_rsp_valid,
    input xlt_rsp_t xlt_cmd_rsp,
    input logic     cmd_xlt_wbdone_valid,
    input wb_slot_t cmd_xlt_wbdone_slot,
    input logic     xlt_cmd_release_valid,
    input logic     xlt_cmd_release_ready,
    input wb_slot_t xlt_cmd_release_slot,

    input logic        cmd_sched_read_valid,
    input logic        cmd_sched_read_ready,
    input flash_read_t cmd_sched_read,
    input logic        sched_cmd_read_done_valid,

    input epoch_event_t [1:0] cmd_blk_epoch_dec,

    input logic cmd_alloc_page_valid,
    input logic alloc_cmd_credit,
    input logic csr_all_ready,
    input logic cmd_csr_init_done,

    // internal
    input logic                                 op_write_valid,
    input cmd_op_t                              op_write_id,
    input logic                                 op_free_valid,
    input cmd_op_t                              op_free_id,
    input logic                                 tag_free_valid,
    input cmd_tag_t                             tag_free,
    input logic     [          MM_COMMANDS-1:0] busy_q,
    input logic                                 error_push,
    input logic                                 refused_done,
    input logic     [        REFUSED_DEPTH-1:0] refused_valid_q,
    input cmd_tag_t [        REFUSED_DEPTH-1:0] refused_tag_q,
    input logic     [$clog2(REFUSED_DEPTH)-1:0] refused_write_q,
    input logic     [$clog2(REFUSED_DEPTH)-1:0] refused_read_q,
    input logic                                 done_out_push,
    input logic                                 done_out_in_ready,

    input logic           cmd_ckpt_event_valid,
    input logic           cmd_ckpt_event_ready,
    input journal_event_t cmd_ckpt_event,
    input logic           ckpt_cmd_event_ack,
    input logic           trim_wait_valid,
    input logic           cmd_ckpt_flush_valid,
    input logic           cmd_ckpt_flush_ready,
    input logic           ckpt_cmd_flush_done,
    input logic           checkpoint_valid
);

  localparam int unsigned OPS = MM_XLT_CREDITS_CMD;

  cpl_desc_t cpl;
  logic cpl_accepted;
  logic wb_expected;
  int xlt_outstanding_q;
  int alloc_outstanding_q;
  int reads_outstanding_q;
  logic [OPS-1:0] ops_in_use_q;

  assign cpl = cpl_desc_t'(m_cpl_tdata);
  assign cpl_accepted = m_cpl_tvalid && m_cpl_tready;
  assign wb_expected = cpl_accepted &&
      (cpl.kind == CPL_READ_WB || (cpl.kind == CPL_CMD_DONE && cpl.action == ACT_WB));

  // COMMAND PORT
  command_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
      s_cmd_tdata
  ));

  no_command_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_tready |-> csr_all_ready && cmd_csr_init_done);

  // COMPLETION PORT
  completion_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      m_cpl_tdata
  ));

  completion_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_tvalid |-> !$isunknown(m_cpl_tdata));

  completion_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_tvalid |-> cpl.reserved == '0);

  wbdone_with_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_xlt_wbdone_valid == wb_expected);

  wbdone_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_xlt_wbdone_valid |-> cmd_xlt_wbdone_slot == cpl.wb_slot);

  release_held :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_cmd_release_valid && !xlt_cmd_release_ready |=> xlt_cmd_release_valid && $stable(
      xlt_cmd_release_slot
  ));

  // REQUESTS TO MM_XLT AND MM_SCHED
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_xlt_req_valid && !cmd_xlt_req_ready |=> cmd_xlt_req_valid && $stable(
      cmd_xlt_req
  ));

  request_from_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_xlt_req_valid |-> cmd_xlt_req.src == REQ_CMD && cmd_xlt_req.op != XOP_CAS);

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_sched_read_valid && !cmd_sched_read_ready |=> cmd_sched_read_valid && $stable(
      cmd_sched_read
  ));

  read_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_sched_read_valid |-> !cmd_sched_read.whole_page);

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_outstanding_q   <= 0;
      alloc_outstanding_q <= 0;
      reads_outstanding_q <= 0;
    end else begin
      xlt_outstanding_q <= xlt_outstanding_q + int'(cmd_xlt_req_valid && cmd_xlt_req_ready) -
          int'(xlt_cmd_rsp_valid);
      alloc_outstanding_q <= alloc_outstanding_q + int'(cmd_alloc_page_valid) -
          int'(alloc_cmd_credit);
      reads_outstanding_q <= reads_outstanding_q +
          int'(cmd_sched_read_valid && cmd_sched_read_ready) - int'(sched_cmd_read_done_valid);
    end
  end

  xlt_credits :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_outstanding_q >= 0 && xlt_outstanding_q <= int'(MM_XLT_CREDITS_CMD));

  alloc_credits :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_outstanding_q >= 0 && alloc_outstanding_q <= int'(MM_ALLOC_CREDITS));

  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding_q >= 0 && reads_outstanding_q <= int'(OPS));

  // PAGE-OPERATION IDS
  // An id is handed out only while free and returned only while in use, so no page is lost or
  // counted twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_in_use_q <= '0;
    end else begin
      if (op_write_valid) ops_in_use_q[op_write_id] <= 1'b1;
      if (op_free_valid) ops_in_use_q[op_free_id] <= 1'b0;
    end
  end

  op_issued_free :
  assert property (@(posedge clk) disable iff (!rst_n) op_write_valid |-> !ops_in_use_q[op_write_id]);

  op_freed_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) op_free_valid |-> ops_in_use_q[op_free_id]);

  op_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) op_write_valid |-> 32'(op_write_id) < OPS);

  // TAGS
  tag_freed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free_valid |-> busy_q[tag_free]);

  refused_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) error_push |-> !refused_valid_q[refused_write_q]);

  refused_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) refused_done |-> refused_valid_q[refused_read_q] &&
      refused_tag_q[refused_read_q] == tag_free);

  refused_not_freeing :
  assert property (@(posedge clk) disable iff (!rst_n) !(refused_done && tag_free_valid));

  completion_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_out_push |-> done_out_in_ready);

  // COVERAGE
  carried_action :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_accepted && cpl.kind == CPL_CMD_DONE && cpl.action != ACT_NONE);

  credits_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) xlt_outstanding_q == int'(MM_XLT_CREDITS_CMD));

  // LOCATION EPOCHS
  // Every lookup result is taken out of its epoch once, never before it arrived
  int epoch_open_q[MM_EPOCHS];
  int epoch_open_next[MM_EPOCHS];
  int epoch_total;

  always_comb begin
    epoch_total = 0;
    for (int epoch = 0; epoch < MM_EPOCHS; epoch++) begin
      epoch_open_next[epoch] = epoch_open_q[epoch];
      if (xlt_cmd_rsp_valid && xlt_cmd_rsp.op == XOP_LOOKUP && xlt_cmd_rsp.epoch == epoch) begin
        epoch_open_next[epoch]++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (cmd_blk_epoch_dec[lane].valid && cmd_blk_epoch_dec[lane].epoch == epoch) begin
          epoch_open_next[epoch]--;
        end
      end
      epoch_total += epoch_open_next[epoch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int epoch = 0; epoch < MM_EPOCHS; epoch++) epoch_open_q[epoch] <= 0;
    end else begin
      for (int epoch = 0; epoch < MM_EPOCHS; epoch++) epoch_open_q[epoch] <= epoch_open_next[epoch];
    end
  end

  for (genvar epoch = 0; epoch < MM_EPOCHS; epoch++) begin : g_epoch
    assert property (@(posedge clk) disable iff (!rst_n) epoch_open_next[epoch] >= 0)
    else $error("epoch %0d taken out more often than lookups were answered in it", epoch);
  end

  assert property (@(posedge clk) disable iff (!rst_n) epoch_total <= OPS)
  else $error("more lookups held in epochs than page operations");

  // JOURNAL RECORDS
  int trims_accepted_q;

  journal_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ckpt_event_valid && !cmd_ckpt_event_ready |=> cmd_ckpt_event_valid && $stable(
      cmd_ckpt_event
  ));

  journal_kind :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ckpt_event_valid |-> cmd_ckpt_event.kind == JR_TRIM);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trims_accepted_q <= 0;
    end else begin
      trims_accepted_q <= trims_accepted_q + int'(cmd_ckpt_event_valid && cmd_ckpt_event_ready) -
          int'(ckpt_cmd_event_ack);
    end
  end

  ack_of_accepted_record :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_cmd_event_ack |-> trims_accepted_q > 0 && trim_wait_valid)
  else $error("trim acknowledge with no accepted record or no waiting page");

  // FLUSH CHECKPOINTS
  int flush_requests_q;

  flush_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ckpt_flush_valid && !cmd_ckpt_flush_ready |=> cmd_ckpt_flush_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_requests_q <= 0;
    end else begin
      flush_requests_q <= flush_requests_q + int'(cmd_ckpt_flush_valid && cmd_ckpt_flush_ready) -
          int'(ckpt_cmd_flush_done);
    end
  end

  flush_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_cmd_flush_done |-> flush_requests_q > 0 && checkpoint_valid)
  else $error("checkpoint done pulse with no flush waiting for it");

endmodule
