// Unit testbench of mm_sched at the default and at a small geometry.
module tb_sched;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic active_default;
  logic active_small;
  logic finished_default;
  logic finished_small;
  int unsigned errors_default;
  int unsigned errors_small;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    active_small   = $test$plusargs("small");
    active_default = !active_small;
  end

  sched_harness #(
      .CHANNELS       (16),
      .WAYS           (8),
      .PLANES         (4),
      .PAGES_PER_BLOCK(256),
      .POOL_ENTRIES   (1024),
      .CONTEXTS       (1024)
  ) u_default (
      .clk     (clk),
      .active  (active_default),
      .finished(finished_default),
      .errors  (errors_default)
  );

  sched_harness #(
      .CHANNELS       (4),
      .WAYS           (2),
      .PLANES         (1),
      .PAGES_PER_BLOCK(16),
      .POOL_ENTRIES   (64),
      .CONTEXTS       (32)
  ) u_small (
      .clk     (clk),
      .active  (active_small),
      .finished(finished_small),
      .errors  (errors_small)
  );

  // RESULT
  initial begin
    int unsigned waited;
    waited = 0;
    @(posedge clk);
    while (!(active_small ? finished_small : finished_default) && waited < WATCHDOG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= WATCHDOG_CYCLES) begin
      $error("watchdog expired");
      $display("TEST FAILED");
    end else if ((active_small ? errors_small : errors_default) != 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
