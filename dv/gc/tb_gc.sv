// GC unit bench over two geometries, one of which runs per test.
module tb_gc;

  localparam int unsigned GEOMETRIES = 3;

  logic                         clk;
  logic        [GEOMETRIES-1:0] run;
  int unsigned                  errors   [GEOMETRIES];
  logic                         finished [GEOMETRIES];
  int unsigned                  selected;
  int unsigned                  cycles;
  string                        test;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // GEOMETRIES
  // One plane with a summary smaller than a slot, two planes with a summary of two units, and the
  // default build. Every summary is read as whole plane pages.
  tb_gc_harness #(
      .CHANNELS(4),
      .WAYS(1),
      .PLANES(1),
      .PAGES_PER_BLOCK(16),
      .SUPERBLOCKS(32),
      .LOGICAL_PAGES(4960)
  ) u_small (
      .clk     (clk),
      .run     (run[0]),
      .errors  (errors[0]),
      .finished(finished[0])
  );

  tb_gc_harness #(
      .CHANNELS(8),
      .WAYS(1),
      .PLANES(2),
      .PAGES_PER_BLOCK(256),
      .SUPERBLOCKS(64),
      .LOGICAL_PAGES(800000)
  ) u_wide (
      .clk     (clk),
      .run     (run[1]),
      .errors  (errors[1]),
      .finished(finished[1])
  );

  tb_gc_harness #(
      .CHANNELS(16),
      .WAYS(8),
      .PLANES(4),
      .PAGES_PER_BLOCK(256),
      .SUPERBLOCKS(4096),
      .LOGICAL_PAGES(1875000000)
  ) u_full_size (
      .clk     (clk),
      .run     (run[2]),
      .errors  (errors[2]),
      .finished(finished[2])
  );

  // SELECTION AND WATCHDOG
  initial begin
    if (!$value$plusargs("geometry=%d", selected)) selected = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (selected >= GEOMETRIES) selected = 0;
    $display("test %s on geometry %0d", test, selected);
    run = '0;
    #1;
    run[selected] = 1'b1;
    fork
      begin
        wait (finished[selected] === 1'b1);
      end
      begin
        repeat (cycles + 1000) @(posedge clk);
        $error("watchdog: test still running after %0d cycles", cycles + 1000);
      end
    join_any
    if (finished[selected] === 1'b1 && errors[selected] == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors[selected]);
    end
  end

endmodule
