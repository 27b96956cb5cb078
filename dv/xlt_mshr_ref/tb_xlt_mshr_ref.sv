// Independent bench of the map cache at a small cache and at the default size.
module tb_xlt_mshr_ref;
  import mm_pkg::*;

  logic clk = 0;
  bit use_default;
  longint max_cycles;
  longint cycles = 0;

  initial begin
    use_default = $test$plusargs("default");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
  end

  always #1 clk = !clk;

  // CONFIGURATIONS
  // Only the selected harness sees a clock.
  logic clk_small;
  logic clk_default;
  assign clk_small   = clk & !use_default;
  assign clk_default = clk & use_default;

  xref_harness #(
      .CACHE_SLOTS  (1024),
      .LOGICAL_PAGES(1 << 24),
      .NAME         ("small")
  ) u_small (
      .clk   (clk_small),
      .active(!use_default)
  );

  xref_harness #(
      .CACHE_SLOTS  (MM_CACHE_SLOTS),
      .LOGICAL_PAGES(MM_LOGICAL_PAGES),
      .NAME         ("default")
  ) u_default (
      .clk   (clk_default),
      .active(use_default)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $error("watchdog: test still running after %0d cycles", max_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end
endmodule
