// Allocator unit bench over four geometries, one of which runs per test.
module tb_alloc;

  localparam int unsigned GEOMETRIES = 4;

  logic                         clk;
  logic        [GEOMETRIES-1:0] run;
  int unsigned                  errors   [GEOMETRIES];
  logic                         finished [GEOMETRIES];
  int unsigned                  planes;
  int unsigned                  full;
  int unsigned                  selected;
  int unsigned                  cycles;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // GEOMETRIES
  // Four planes and one summary unit, one plane with half-line summary writes, two planes with
  // two summary units per superblock, and the full-size default build.
  tb_alloc_harness #(
      .CHANNELS(4),
      .WAYS(1),
      .PLANES(4),
      .PAGES_PER_BLOCK(4),
      .SUPERBLOCKS(64)
  ) u_four_planes (
      .clk     (clk),
      .run     (run[0]),
      .errors  (errors[0]),
      .finished(finished[0])
  );

  tb_alloc_harness #(
      .CHANNELS(4),
      .WAYS(2),
      .PLANES(1),
      .PAGES_PER_BLOCK(8),
      .SUPERBLOCKS(64)
  ) u_one_plane (
      .clk     (clk),
      .run     (run[1]),
      .errors  (errors[1]),
      .finished(finished[1])
  );

  tb_alloc_harness #(
      .CHANNELS(8),
      .WAYS(1),
      .PLANES(2),
      .PAGES_PER_BLOCK(256),
      .SUPERBLOCKS(64)
  ) u_two_summary_units (
      .clk     (clk),
      .run     (run[2]),
      .errors  (errors[2]),
      .finished(finished[2])
  );

  tb_alloc_harness #(
      .CHANNELS(16),
      .WAYS(8),
      .PLANES(4),
      .PAGES_PER_BLOCK(256),
      .SUPERBLOCKS(4096)
  ) u_full_size (
      .clk     (clk),
      .run     (run[3]),
      .errors  (errors[3]),
      .finished(finished[3])
  );

  // SELECTION AND WATCHDOG
  initial begin
    if (!$value$plusargs("planes=%d", planes)) planes = 4;
    if (!$value$plusargs("full=%d", full)) full = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    case (planes)
      1: selected = 1;
      2: selected = 2;
      default: selected = 0;
    endcase
    if (full != 0) selected = 3;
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
