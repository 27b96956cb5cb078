// Drives one mm_burst_fill with random jobs, stalls and late write responses against a model.
module tb_burst_fill_harness
  import mm_pkg::*;
  import tb_common_blocks_pkg::*;
#(
    parameter  int unsigned MAX_BEATS = 40,
    localparam int unsigned COUNT_W   = $clog2(MAX_BEATS + 1),
    localparam int unsigned BEAT_W    = (MAX_BEATS > 1) ? $clog2(MAX_BEATS) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        traffic,
    input  int unsigned seed,
    input  int unsigned load_percent,
    input  int unsigned ready_percent,
    output int unsigned errors,
    output int unsigned transfers,
    output logic        idle
);

  localparam int unsigned RESPONSE_DELAY_MAX = 24;

  logic                            start_valid;
  logic                            start_ready;
  logic [      MM_DRAM_ADDR_W-1:0] start_base;
  logic [             COUNT_W-1:0] start_beats;
  logic [       MM_DRAM_LID_W-1:0] start_id;
  logic                            busy;
  logic                            sending;
  logic [              BEAT_W-1:0] beat;
  logic                            done_valid;
  logic                            done_ready;
  logic                            aw_valid;
  logic                            aw_ready;
  dram_a_t                         aw;
  logic                            w_valid;
  logic                            w_ready;
  logic                            w_last;
  logic                            b_valid;
  logic [       MM_DRAM_LID_W-1:0] b_id;

  mm_burst_fill #(
      .MAX_BEATS(MAX_BEATS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_base (start_base),
      .start_beats(start_beats),
      .start_id   (start_id),
      .busy       (busy),
      .sending    (sending),
      .beat       (beat),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .aw_valid   (aw_valid),
      .aw_ready   (aw_ready),
      .aw         (aw),
      .w_valid    (w_valid),
      .w_ready    (w_ready),
      .w_last     (w_last),
      .b_valid    (b_valid),
      .b_id       (b_id)
  );

  // MODEL STATE
  bit                          job_open;
  longint unsigned             job_base;
  int unsigned                 job_beats;
  logic        [MM_DRAM_LID_W-1:0] job_id;
  int unsigned                 aw_beats;
  int unsigned                 w_beats;
  int unsigned                 bursts_sent;
  int unsigned                 bursts_answered;
  int unsigned                 response_due[$];
  int unsigned                 now;

  task automatic fail(input string message);
    $error("burst fill %0d: %s", MAX_BEATS, message);
    errors++;
  endtask

  // STIMULUS
  initial begin
    void'($urandom(seed));
    start_valid = 1'b0;
    start_base  = '0;
    start_beats = '0;
    start_id    = '0;
    done_ready  = 1'b0;
    aw_ready    = 1'b0;
    w_ready     = 1'b0;
    b_valid     = 1'b0;
    b_id        = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        start_valid = 1'b0;
        b_valid     = 1'b0;
        continue;
      end
      if (job_open) start_valid = 1'b0;
      if (!start_valid && !job_open && traffic && chance(load_percent)) begin
        start_valid = 1'b1;
        start_base  = MM_DRAM_ADDR_W'({$urandom, $urandom}) & ~MM_DRAM_ADDR_W'(511);
        start_beats = COUNT_W'($urandom_range(MAX_BEATS, 1));
        start_id    = MM_DRAM_LID_W'($urandom_range(126));
      end
      aw_ready   = chance(ready_percent);
      w_ready    = chance(ready_percent);
      done_ready = chance(ready_percent);
      // A response for another id now and then, which the block must ignore
      b_valid    = 1'b0;
      if (response_due.size() != 0 && response_due[0] <= now) begin
        b_valid = 1'b1;
        b_id    = job_id;
      end else if (chance(5)) begin
        b_valid = 1'b1;
        b_id    = job_id + MM_DRAM_LID_W'(1);
      end
    end
  end

  // MODEL AND CHECKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open        = 1'b0;
      aw_beats        = 0;
      w_beats         = 0;
      bursts_sent     = 0;
      bursts_answered = 0;
      response_due.delete();
      now = 0;
    end else begin
      now++;
      if (busy != job_open) fail("busy differs from the model");
      if (start_valid && start_ready) begin
        if (job_open) fail("job taken while the previous one is open");
        job_open        = 1'b1;
        job_base        = longint'(start_base);
        job_beats       = int'(start_beats);
        job_id          = start_id;
        aw_beats        = 0;
        w_beats         = 0;
        bursts_sent     = 0;
        bursts_answered = 0;
      end else if (start_valid && job_open) begin
        fail("start ready while a job is open");
      end
      if (aw_valid && aw_ready) begin
        int unsigned length;
        length = (job_beats - aw_beats > 16) ? 16 : job_beats - aw_beats;
        if (!job_open || aw_beats >= job_beats) fail("address with no beats left");
        if (longint'(aw.addr) != job_base + longint'(aw_beats) * 32 || aw.id != job_id ||
            int'(aw.len) + 1 != length) begin
          fail($sformatf("address %h id %0d len %0d, expected %h id %0d len %0d", aw.addr,
                         aw.id, aw.len, job_base + longint'(aw_beats) * 32, job_id, length - 1));
        end
        aw_beats += length;
        bursts_sent++;
        response_due.push_back(now + $urandom_range(RESPONSE_DELAY_MAX, 1));
      end
      if (w_valid && w_ready) begin
        bit last;
        last = w_beats % 16 == 15 || w_beats + 1 == job_beats;
        if (!job_open || w_beats >= job_beats) fail("beat with no beats left");
        if (int'(beat) != w_beats || w_last != last) begin
          fail($sformatf("beat %0d last %0b, expected %0d last %0b", beat, w_last, w_beats, last));
        end
        w_beats++;
        transfers++;
      end
      if (b_valid && b_id == job_id && response_due.size() != 0) begin
        void'(response_due.pop_front());
        bursts_answered++;
      end
      if (done_valid) begin
        if (w_beats != job_beats || aw_beats != job_beats || bursts_answered != bursts_sent) begin
          fail($sformatf("done after %0d of %0d beats and %0d of %0d responses", w_beats,
                         job_beats, bursts_answered, bursts_sent));
        end
        if (done_ready) job_open = 1'b0;
      end
    end
  end

  assign idle = !job_open && !start_valid;

endmodule
