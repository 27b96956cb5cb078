// Location epochs of the erase fence: outstanding reads per epoch and the fence sequence.
module mm_blk_epoch
  import mm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    output epoch_t             blk_epoch,
    input  epoch_event_t       xlt_blk_epoch_inc,
    input  epoch_event_t       gtd_blk_epoch_inc,
    input  epoch_event_t [1:0] cmd_blk_epoch_dec,
    input  epoch_event_t [1:0] mshr_blk_epoch_dec,
    input  logic               gc_blk_fence_valid,
    output logic               gc_blk_fence_ready,
    input  sb_t                gc_blk_fence,
    output logic               blk_gc_fence_done_valid,
    output sb_t                blk_gc_fence_done
);

  localparam int unsigned COUNTER_W = 12;  // outstanding reads of one epoch
  localparam int unsigned INCS = 2;
  localparam int unsigned DECS = 4;
  // An increment may carry an epoch read from blk_epoch up to two cycles earlier, and spends one
  // more in the input register, so an epoch is judged drained only this long after it was left.
  localparam int unsigned SETTLE = 4;

  // Checker flags, watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [MM_EPOCHS-1:0] underflow;
  logic [MM_EPOCHS-1:0] overflow;
  // verilator lint_on UNUSEDSIGNAL

  // INPUT REGISTER
  epoch_event_t [INCS-1:0] inc_q;
  epoch_event_t [DECS-1:0] dec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
      dec_q <= '0;
    end else begin
      inc_q <= {gtd_blk_epoch_inc, xlt_blk_epoch_inc};
      dec_q <= {mshr_blk_epoch_dec, cmd_blk_epoch_dec};
    end
  end

  // COUNTERS
  logic [COUNTER_W-1:0] counter_q[MM_EPOCHS];
  logic [MM_EPOCHS-1:0] drained;
  logic [2:0] inc_count[MM_EPOCHS];
  logic [2:0] dec_count[MM_EPOCHS];

  always_comb begin
    for (int e = 0; e < MM_EPOCHS; e++) begin
      inc_count[e] = '0;
      dec_count[e] = '0;
      for (int i = 0; i < INCS; i++) begin
        inc_count[e] += 3'(inc_q[i].valid && inc_q[i].epoch == epoch_t'(e));
      end
      for (int d = 0; d < DECS; d++) begin
        dec_count[e] += 3'(dec_q[d].valid && dec_q[d].epoch == epoch_t'(e));
      end
      drained[e] = counter_q[e] == '0 && inc_count[e] == '0;
      underflow[e] = (COUNTER_W + 1)'(counter_q[e]) + (COUNTER_W + 1)'(inc_count[e]) <
          (COUNTER_W + 1)'(dec_count[e]);
      overflow[e] = (COUNTER_W + 1)'(counter_q[e]) + (COUNTER_W + 1)'(inc_count[e]) >
          (COUNTER_W + 1)'({COUNTER_W{1'b1}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < MM_EPOCHS; e++) begin
        counter_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < MM_EPOCHS; e++) begin
        counter_q[e] <= counter_q[e] + COUNTER_W'(inc_count[e]) - COUNTER_W'(dec_count[e]);
      end
    end
  end


  // FENCE
  epoch_t current_q;
  epoch_t recorded_q;
  epoch_t next_epoch;
  logic fence_active_q;
  sb_t fence_sb_q;
  logic [$clog2(SETTLE+1)-1:0] settle_q;
  logic advance;
  logic others_drained;
  logic fence_met;

  assign next_epoch = current_q + 1'b1;
  assign gc_blk_fence_ready = !fence_active_q;
  assign advance = fence_active_q && current_q == recorded_q && drained[next_epoch];

  always_comb begin
    others_drained = 1'b1;
    for (int e = 0; e < MM_EPOCHS; e++) begin
      if (epoch_t'(e) != current_q && !drained[e]) begin
        others_drained = 1'b0;
      end
    end
  end

  assign fence_met = fence_active_q && current_q != recorded_q && settle_q == '0 && others_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
      recorded_q <= '0;
      fence_active_q <= 1'b0;
      settle_q <= '0;
      blk_gc_fence_done_valid <= 1'b0;
    end else begin
      blk_gc_fence_done_valid <= fence_met;
      if (gc_blk_fence_valid && gc_blk_fence_ready) begin
        fence_active_q <= 1'b1;
        recorded_q <= current_q;
      end else if (fence_met) begin
        fence_active_q <= 1'b0;
      end
      if (advance) begin
        current_q <= next_epoch;
        settle_q  <= ($clog2(SETTLE + 1))'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gc_blk_fence_valid && gc_blk_fence_ready) begin
      fence_sb_q <= gc_blk_fence;
    end
  end

  assign blk_epoch = current_q;
  assign blk_gc_fence_done = fence_sb_q;

endmodule
