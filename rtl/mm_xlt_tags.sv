// Tag rows of the map cache, split into banks that each register their own addresses.
module mm_xlt_tags #(
    parameter int unsigned SETS = 4096,
    parameter int unsigned WIDTH = 480,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned BANK_SETS = (SETS > 512) ? 512 : SETS,
    localparam int unsigned BANKS = SETS / BANK_SETS,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned OFFSET_W = (BANK_SETS > 1) ? $clog2(BANK_SETS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Addresses come one cycle ahead of their enables
    input  logic             rd_en,
    input  logic [SET_W-1:0] rd_addr_early,
    output logic [WIDTH-1:0] rd_data,
    input  logic             wr_en,
    input  logic [SET_W-1:0] wr_addr_early,
    input  logic [WIDTH-1:0] wr_data
);

  function automatic logic [BANK_W-1:0] bank_of(logic [SET_W-1:0] set);
    return BANK_W'(32'(set) >> OFFSET_W);
  endfunction

  logic [BANK_W-1:0] rd_bank_q;
  logic [BANK_W-1:0] wr_bank_q;
  logic [BANK_W-1:0] rd_data_bank_q;
  logic [WIDTH-1:0] bank_rd_data[BANKS];

  // BANK OF EACH ACCESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
      wr_bank_q <= '0;
    end else begin
      rd_bank_q <= bank_of(rd_addr_early);
      wr_bank_q <= bank_of(wr_addr_early);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_bank_q <= '0;
    end else if (rd_en) begin
      rd_data_bank_q <= rd_bank_q;
    end
  end

  assign rd_data = bank_rd_data[rd_data_bank_q];

  // BANKS
  // Each bank loads its address copy only for accesses that fall in it. The copies therefore
  // differ, synthesis keeps them apart, and each drives the tiles of one bank only.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [OFFSET_W-1:0] rd_offset_q;
    logic [OFFSET_W-1:0] wr_offset_q;
    logic                bank_rd_en;
    logic                bank_wr_en;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_offset_q <= '0;
      end else if (bank_of(rd_addr_early) == BANK_W'(bank)) begin
        rd_offset_q <= OFFSET_W'(rd_addr_early);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_offset_q <= '0;
      end else if (bank_of(wr_addr_early) == BANK_W'(bank)) begin
        wr_offset_q <= OFFSET_W'(wr_addr_early);
      end
    end

    assign bank_rd_en = rd_en && (rd_bank_q == BANK_W'(bank));
    assign bank_wr_en = wr_en && (wr_bank_q == BANK_W'(bank));

    mm_ram_1r1w #(
        .DEPTH(BANK_SETS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (bank_rd_en),
        .rd_addr(rd_offset_q),
        .rd_data(bank_rd_data[bank]),
        .wr_en  (bank_wr_en),
        .wr_addr(wr_offset_q),
        .wr_data(wr_data)
    );
  end

endmodule
