// Writes one map-cache slot full of a constant entry through the DRAM port.
module mm_mshr_fill
  import mm_pkg::*;
#(
    localparam int unsigned BURST_BEATS = 16,
    localparam int unsigned SLOT_BEATS = MM_ENTRIES_PER_MAP_PAGE * MM_ENTRY_W / MM_DRAM_DATA_W,
    localparam int unsigned BURSTS = SLOT_BEATS / BURST_BEATS,
    localparam int unsigned BEAT_W = $clog2(SLOT_BEATS),
    localparam int unsigned BURST_W = $clog2(BURSTS)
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

  logic                          busy_q;
  logic                          finished_q;
  miss_id_t                      miss_q;
  cslot_t                        cslot_q;
  logic                          unc_q;
  logic     [MM_DRAM_ADDR_W-1:0] slot_addr_q;
  logic     [         BURST_W:0] aw_count_q;
  logic     [          BEAT_W:0] w_count_q;
  logic     [         BURST_W:0] b_count_q;
  logic                          aw_fire;
  logic                          w_fire;
  entry_t                        fill_entry;

  assign job_ready  = !busy_q;
  assign aw_fire    = mshr_dram_aw_valid && mshr_dram_aw_ready;
  assign w_fire     = mshr_dram_w_valid && mshr_dram_w_ready;
  assign fill_entry = unc_q ? MM_ENTRY_UNC : MM_ENTRY_UNMAPPED;

  // JOB STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      finished_q <= 1'b0;
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
    end else if (!busy_q) begin
      if (job_valid) begin
        busy_q     <= 1'b1;
        aw_count_q <= '0;
        w_count_q  <= '0;
        b_count_q  <= '0;
      end
    end else if (finished_q) begin
      if (done_ready) begin
        busy_q     <= 1'b0;
        finished_q <= 1'b0;
      end
    end else begin
      if (aw_fire) begin
        aw_count_q <= aw_count_q + (BURST_W + 1)'(1);
      end
      if (w_fire) begin
        w_count_q <= w_count_q + (BEAT_W + 1)'(1);
      end
      if (dram_mshr_b_valid) begin
        b_count_q <= b_count_q + (BURST_W + 1)'(1);
        if (b_count_q == (BURST_W + 1)'(BURSTS - 1)) begin
          finished_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!busy_q && job_valid) begin
      miss_q      <= job_miss;
      cslot_q     <= job_cslot;
      unc_q       <= job_unc;
      slot_addr_q <= cache_base + (MM_DRAM_ADDR_W'(job_cslot) << 14);
    end
  end

  // BURSTS
  assign mshr_dram_aw_valid = busy_q && !finished_q && aw_count_q != (BURST_W + 1)'(BURSTS);
  assign mshr_dram_aw.id    = '0;
  assign mshr_dram_aw.addr  = slot_addr_q + (MM_DRAM_ADDR_W'(aw_count_q[BURST_W-1:0]) << 9);
  assign mshr_dram_aw.len   = 8'(BURST_BEATS - 1);

  assign mshr_dram_w_valid  = busy_q && !finished_q && w_count_q != (BEAT_W + 1)'(SLOT_BEATS);
  assign mshr_dram_w.data   = {(MM_DRAM_DATA_W / MM_ENTRY_W) {fill_entry}};
  assign mshr_dram_w.strb   = '1;
  assign mshr_dram_w.last   = w_count_q[3:0] == 4'(BURST_BEATS - 1);

  assign done_valid = busy_q && finished_q;
  assign done_miss  = miss_q;
  assign done_cslot = cslot_q;
  assign done_unc   = unc_q;

endmodule
