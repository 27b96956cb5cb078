// Writes one map-cache slot full of a constant entry through the DRAM port.
module mm_mshr_fill
  import mm_pkg::*;
#(
    localparam int unsigned SLOT_BEATS = MM_ENTRIES_PER_MAP_PAGE * MM_ENTRY_W / MM_DRAM_DATA_W,
    localparam int unsigned BEAT_W = $clog2(SLOT_BEATS),
    localparam int unsigned COUNT_W = $clog2(SLOT_BEATS + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [MM_DRAM_ADDR_W-1:0] cache_base,

    // JOBS
    input  logic     job_valid,
    output logic     job_ready,
    input  miss_id_t job_miss,
    input  cslot_t   job_cslot,
    input  logic     job_unc,
    output logic     done_valid,
    input  logic     done_ready,
    output miss_id_t done_miss,
    output cslot_t   done_cslot,
    output logic     done_unc,

    // DRAM WRITE CHANNELS
    output logic    mshr_dram_aw_valid,
    input  logic    mshr_dram_aw_ready,
    output dram_a_t mshr_dram_aw,
    output logic    mshr_dram_w_valid,
    input  logic    mshr_dram_w_ready,
    output dram_w_t mshr_dram_w,
    input  logic    dram_mshr_b_valid
);

  logic                  start;
  logic                  unused_busy;
  logic                  unused_sending;
  logic     [BEAT_W-1:0] unused_beat;
  logic                  unused_b_fields;
  miss_id_t              miss_q;
  cslot_t                cslot_q;
  logic                  unc_q;
  entry_t                fill_entry;

  assign start      = job_valid && job_ready;
  assign fill_entry = unc_q ? MM_ENTRY_UNC : MM_ENTRY_UNMAPPED;

  always_ff @(posedge clk) begin
    if (start) begin
      miss_q  <= job_miss;
      cslot_q <= job_cslot;
      unc_q   <= job_unc;
    end
  end

  // Fills are the only writes of mm_mshr, so every response is theirs
  assign unused_b_fields = ^{unused_busy, unused_sending, unused_beat};

  mm_burst_fill #(
      .MAX_BEATS(SLOT_BEATS)
  ) u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(job_valid),
      .start_ready(job_ready),
      .start_base (cache_base + (MM_DRAM_ADDR_W'(job_cslot) << 14)),
      .start_beats(COUNT_W'(SLOT_BEATS)),
      .start_id   ('0),
      .busy       (unused_busy),
      .sending    (unused_sending),
      .beat       (unused_beat),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .aw_valid   (mshr_dram_aw_valid),
      .aw_ready   (mshr_dram_aw_ready),
      .aw         (mshr_dram_aw),
      .w_valid    (mshr_dram_w_valid),
      .w_ready    (mshr_dram_w_ready),
      .w_last     (mshr_dram_w.last),
      .b_valid    (dram_mshr_b_valid),
      .b_id       ('0)
  );

  assign mshr_dram_w.data = {(MM_DRAM_DATA_W / MM_ENTRY_W) {fill_entry}};
  assign mshr_dram_w.strb = '1;

  assign done_miss = miss_q;
  assign done_cslot = cslot_q;
  assign done_unc = unc_q;

endmodule
