// Directory line cache: pending lines installed into a one-port RAM, with their tags in bit 31.
module mm_gtd_cache
  import mm_pkg::*;
#(
    parameter int unsigned PENDING = MM_READS_GTD,
    parameter int unsigned LINE_W = 16,
    parameter int unsigned CACHE_LINES = 256,
    localparam int unsigned PENDING_W = $clog2(PENDING),
    localparam int unsigned INDEX_W = $clog2(CACHE_LINES),
    localparam int unsigned TAG_W = LINE_W - INDEX_W
) (
    input logic clk,
    input logic rst_n,

    // INSTALLS
    input logic [PENDING-1:0] install_candidate,  // ready, with no waiter and no write
    input logic [LINE_W-1:0] pend_line[PENDING],
    input logic [MM_DRAM_DATA_W-1:0] pend_data[PENDING],
    output logic install_valid,
    output logic [PENDING_W-1:0] install_entry,

    // READS
    input  logic                      issue,
    input  logic [       INDEX_W-1:0] issue_index,
    input  logic [       INDEX_W-1:0] index_s1,
    output logic [MM_DRAM_DATA_W-1:0] data_s1,
    input  logic [       INDEX_W-1:0] index_s2,
    input  logic [         TAG_W-1:0] tag_s2,
    input  logic [MM_DRAM_DATA_W-1:0] data_s2,
    output logic                      hit_s2,

    input logic tag_clear
);

  localparam int unsigned LINE_ENTRIES = MM_DRAM_DATA_W / MM_ENTRY_W;

  typedef logic [MM_DRAM_DATA_W-1:0] line_data_t;

  // Open output of the encoder
  // verilator lint_off UNUSEDSIGNAL
  logic [PENDING-1:0] install_onehot;
  // verilator lint_on UNUSEDSIGNAL

  // INSTALL SELECT
  // An entry with no waiter and no write outstanding copies its line into the cache and retires.
  logic [INDEX_W-1:0] install_index;

  mm_prio_enc #(
      .WIDTH(PENDING)
  ) u_install_enc (
      .request(install_candidate),
      .valid  (install_valid),
      .index  (install_entry),
      .onehot (install_onehot)
  );

  assign install_index = pend_line[install_entry][INDEX_W-1:0];

  // LINE DATA
  // The tag of a cached line is kept in bit 31 of its entries, which the directory holds at zero,
  // so the tags need no array of their own.
  if (TAG_W > LINE_ENTRIES) begin : g_tag_room
    $error("mm_gtd: a %0d-bit line tag does not fit in bit 31 of %0d entries", TAG_W, LINE_ENTRIES);
  end

  function automatic line_data_t with_tag(line_data_t data, logic [TAG_W-1:0] tag);
    line_data_t result = data;
    for (int word = 0; word < LINE_ENTRIES; word++) begin
      result[word*MM_ENTRY_W+MM_PPA_W] = (word < TAG_W) ? tag[word] : 1'b0;
    end
    return result;
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(line_data_t data);
    logic [TAG_W-1:0] tag;
    for (int word = 0; word < TAG_W; word++) begin
      tag[word] = data[word*MM_ENTRY_W+MM_PPA_W];
    end
    return tag;
  endfunction

  line_data_t ram_rd_data;
  line_data_t install_data;

  assign install_data = with_tag(
      pend_data[install_entry], pend_line[install_entry][LINE_W-1:INDEX_W]
  );

  mm_ram_1p #(
      .DEPTH(CACHE_LINES),
      .WIDTH(MM_DRAM_DATA_W)
  ) u_line_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (install_valid || issue),
      .we     (install_valid),
      .addr   (install_valid ? install_index : issue_index),
      .wr_data(install_data),
      .rd_data(ram_rd_data)
  );

  // Take an install of the same index in this cycle, since the read returned the line before it
  assign data_s1 = (install_valid && install_index == index_s1) ? install_data : ram_rd_data;

  // TAGS
  logic tag_valid_q[CACHE_LINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CACHE_LINES; i++) begin
        tag_valid_q[i] <= 1'b0;
      end
    end else if (tag_clear) begin
      for (int i = 0; i < CACHE_LINES; i++) begin
        tag_valid_q[i] <= 1'b0;
      end
    end else if (install_valid) begin
      tag_valid_q[install_index] <= 1'b1;
    end
  end

  assign hit_s2 = tag_valid_q[index_s2] && tag_of(data_s2) == tag_s2;

endmodule
