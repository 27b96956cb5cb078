// Random traffic test of the shared primitives against their models.
module tb_common_blocks;

  localparam int unsigned HARNESSES = 18;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned ERROR_STOP = 20;

  logic        clk;
  logic        rst_n;
  logic        traffic;
  int unsigned seed;
  int unsigned cycles;
  int unsigned reset_at;
  int unsigned load_percent;
  int unsigned ready_percent;
  int unsigned cycle;
  int unsigned errors        [HARNESSES];
  int unsigned transfers     [HARNESSES];
  logic        idle          [HARNESSES];
  int unsigned total_errors;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // SETTINGS
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = cycles / 2;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 70;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;
  end

  // WATCHDOG
  initial begin
    @(posedge clk);
    repeat (cycles + DRAIN_CYCLES + 100) @(posedge clk);
    $error("watchdog: test still running after %0d cycles", cycles + DRAIN_CYCLES + 100);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

  // HARNESSES
  tb_fifo_harness #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 0),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[0]),
      .transfers    (transfers[0]),
      .idle         (idle[0])
  );

  tb_fifo_harness #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_fifo_4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 1),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[1]),
      .transfers    (transfers[1]),
      .idle         (idle[1])
  );

  tb_fifo_harness #(
      .WIDTH      (70),
      .DEPTH      (6),
      .ALMOST_FULL(4)
  ) u_fifo_6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 2),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[2]),
      .transfers    (transfers[2]),
      .idle         (idle[2])
  );

  tb_skid_harness #(
      .WIDTH(8)
  ) u_skid_8 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 3),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[3]),
      .transfers    (transfers[3]),
      .idle         (idle[3])
  );

  tb_skid_harness #(
      .WIDTH(100)
  ) u_skid_100 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 4),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[4]),
      .transfers    (transfers[4]),
      .idle         (idle[4])
  );

  tb_rr_arb_harness #(
      .REQUESTERS(1)
  ) u_arb_1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 5),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[5]),
      .transfers    (transfers[5]),
      .idle         (idle[5])
  );

  tb_rr_arb_harness #(
      .REQUESTERS(5)
  ) u_arb_5 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 6),
      .load_percent (load_percent / 3),
      .ready_percent(ready_percent),
      .errors       (errors[6]),
      .transfers    (transfers[6]),
      .idle         (idle[6])
  );

  tb_rr_arb_harness #(
      .REQUESTERS(8)
  ) u_arb_8 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 7),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[7]),
      .transfers    (transfers[7]),
      .idle         (idle[7])
  );

  tb_credit_harness #(
      .CREDITS(1)
  ) u_credit_1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 8),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[8]),
      .transfers    (transfers[8]),
      .idle         (idle[8])
  );

  tb_credit_harness #(
      .CREDITS(6)
  ) u_credit_6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 9),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[9]),
      .transfers    (transfers[9]),
      .idle         (idle[9])
  );

  tb_prio_enc_harness #(
      .WIDTH(1)
  ) u_prio_1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 10),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[10]),
      .transfers    (transfers[10]),
      .idle         (idle[10])
  );

  tb_prio_enc_harness #(
      .WIDTH(45)
  ) u_prio_45 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 11),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[11]),
      .transfers    (transfers[11]),
      .idle         (idle[11])
  );

  tb_ram_1p_harness #(
      .DEPTH(100),
      .WIDTH(13)
  ) u_ram_1p_100 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 12),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[12]),
      .transfers    (transfers[12]),
      .idle         (idle[12])
  );

  tb_ram_1p_harness #(
      .DEPTH(16),
      .WIDTH(70)
  ) u_ram_1p_16 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 13),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[13]),
      .transfers    (transfers[13]),
      .idle         (idle[13])
  );

  tb_ram_1r1w_harness #(
      .DEPTH(37),
      .WIDTH(9)
  ) u_ram_1r1w_37 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 14),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[14]),
      .transfers    (transfers[14]),
      .idle         (idle[14])
  );

  tb_ram_1r1w_harness #(
      .DEPTH(8),
      .WIDTH(40)
  ) u_ram_1r1w_8 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 15),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[15]),
      .transfers    (transfers[15]),
      .idle         (idle[15])
  );

  tb_burst_fill_harness #(
      .MAX_BEATS(7)
  ) u_burst_fill_7 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 16),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[16]),
      .transfers    (transfers[16]),
      .idle         (idle[16])
  );

  tb_burst_fill_harness #(
      .MAX_BEATS(40)
  ) u_burst_fill_40 (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic      (traffic),
      .seed         (seed * 32 + 17),
      .load_percent (load_percent),
      .ready_percent(ready_percent),
      .errors       (errors[17]),
      .transfers    (transfers[17]),
      .idle         (idle[17])
  );

  // SEQUENCE
  // Reset changes on the rising edge like a synchronized reset, so every harness sees it settled
  // when it drives on the falling edge.
  initial begin
    static bit all_idle;
    rst_n   = 1'b0;
    traffic = 1'b0;
    cycle   = 0;
    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    traffic <= 1'b1;

    // Stop early once the failures are plain, well before the simulator's own error limit
    while (cycle < cycles && errors.sum() < ERROR_STOP) begin
      @(posedge clk);
      cycle++;
      if (reset_at != 0 && cycle == reset_at) begin
        rst_n <= 1'b0;
      end
      if (reset_at != 0 && cycle == reset_at + 3) begin
        rst_n <= 1'b1;
      end
    end

    // Drain, with the watchdog bounding the wait
    traffic <= 1'b0;
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      all_idle = 1'b1;
      foreach (idle[harness]) all_idle &= idle[harness];
      if (all_idle) break;
    end
    if (!all_idle) begin
      $error("watchdog: harnesses still busy %0d cycles after traffic stopped", DRAIN_CYCLES);
      total_errors++;
    end

    // Verdict
    $display("transfers per harness: %p", transfers);
    foreach (errors[harness]) begin
      total_errors += errors[harness];
      if (transfers[harness] < cycle / 50) begin
        $error("harness %0d made only %0d transfers", harness, transfers[harness]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", total_errors);
    end
  end

endmodule
