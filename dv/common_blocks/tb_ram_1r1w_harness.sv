// Drives one mm_ram_1r1w against an array model.
module tb_ram_1r1w_harness
  import tb_common_blocks_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  bit                read_pending;
  bit                read_known;
  logic [ WIDTH-1:0] read_expected;
  logic [ADDR_W-1:0] read_addr;

  mm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // STIMULUS
  // A quarter of the reads hit the address written in the same cycle and must see the old word.
  initial begin
    static bit reset_seen = 1'b1;
    static bit first_edge;
    void'($urandom(seed));
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    forever begin
      @(negedge clk);
      first_edge = reset_seen && rst_n;
      reset_seen = !rst_n;
      rd_en = !rst_n || first_edge || (traffic && chance(load_percent));
      wr_en = rst_n && (first_edge || (traffic && chance(load_percent)));
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_addr = chance(25) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'(random_bits());
    end
  end

  // MODEL AND CHECKS
  initial begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      written[entry] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending = 1'b0;
    end else begin
      if (read_pending && read_known) begin
        if (rd_data != read_expected) begin
          $error("ram_1r1w %0dx%0d: read %0h at %0d, expected %0h", DEPTH, WIDTH, rd_data,
                 read_addr, read_expected);
          errors++;
        end
        transfers++;
      end
      read_pending = rd_en;
      if (read_pending) begin
        read_addr     = rd_addr;
        read_known    = written[rd_addr];
        read_expected = model[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
  end

  assign idle = 1'b1;

endmodule
